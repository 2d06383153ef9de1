# ============================================================================
# update_atomic.sby: old-or-new answers during updates, proof build
# ============================================================================

[options]
mode bmc
depth 612

[engines]
abc bmc3

[script]
read_slang -DDW_ACL_CFG_PROOF -I . fv_update_env.sv fv_update_atomic.sv dw_secded_enc.v dw_secded_dec.v dw_secded_col.v dw_secded_pick.v dw_ram_1p.v dw_ram_1r1w.v dw_fifo_sync.v dw_ss.v dw_bv_stage.v dw_bv_valid.v dw_bv_row.v dw_bv.v dw_pr_tree.v dw_pr.v dw_at.v dw_sh_ram_copy.v dw_sh_rec.v dw_sh_port.v dw_sh_map.v dw_sh_prio_next.v dw_sh_prio_pick.v dw_sh_prio.v dw_sh_occ.v dw_sh_fix.v dw_sh_inj.v dw_sh_first.v dw_sh_mnt.v dw_sh_evt.v dw_sh_hold.v dw_sh.v dw_ue_penc.v dw_ue_cmd.v dw_ue_bind.v dw_ue_dec.v dw_ue_place.v dw_ue_pred.v dw_ue_move.v dw_ue_chain.v dw_ue_rst.v dw_ue_tok.v dw_ue_cpl.v dw_ue_shio.v dw_ue_rewrite.v dw_ue_issue.v dw_ue_seq.v dw_ue_exec.v dw_ue.v --top fv_update_atomic
prep -flatten -top fv_update_atomic
# The AIGER writer takes no x, so the undefined bits left by memory and
# shift mapping become free inputs
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
../update_env/fv_update_env.sv
fv_update_atomic.sv
../../../rtl/include/dw_acl_cfg_full.vh
../../../rtl/include/dw_acl_cfg_proof.vh
../../../rtl/include/dw_acl_cfg_small.vh
../../../rtl/include/dw_acl_defs.vh
../../../rtl/bv/dw_bv_ops.vh
../../../rtl/ue/dw_ue_defs.vh
../../../rtl/common/dw_secded_enc.v
../../../rtl/common/dw_secded_dec.v
../../../rtl/common/dw_secded_col.v
../../../rtl/common/dw_secded_pick.v
../../../rtl/common/dw_ram_1p.v
../../../rtl/common/dw_ram_1r1w.v
../../../rtl/common/dw_fifo_sync.v
../../../rtl/ss/dw_ss.v
../../../rtl/bv/dw_bv_stage.v
../../../rtl/bv/dw_bv_valid.v
../../../rtl/bv/dw_bv_row.v
../../../rtl/bv/dw_bv.v
../../../rtl/pr/dw_pr_tree.v
../../../rtl/pr/dw_pr.v
../../../rtl/at/dw_at.v
../../../rtl/sh/dw_sh_ram_copy.v
../../../rtl/sh/dw_sh_rec.v
../../../rtl/sh/dw_sh_port.v
../../../rtl/sh/dw_sh_map.v
../../../rtl/sh/dw_sh_prio_next.v
../../../rtl/sh/dw_sh_prio_pick.v
../../../rtl/sh/dw_sh_prio.v
../../../rtl/sh/dw_sh_occ.v
../../../rtl/sh/dw_sh_fix.v
../../../rtl/sh/dw_sh_inj.v
../../../rtl/sh/dw_sh_first.v
../../../rtl/sh/dw_sh_mnt.v
../../../rtl/sh/dw_sh_evt.v
../../../rtl/sh/dw_sh_hold.v
../../../rtl/sh/dw_sh.v
../../../rtl/ue/dw_ue_penc.v
../../../rtl/ue/dw_ue_cmd.v
../../../rtl/ue/dw_ue_bind.v
../../../rtl/ue/dw_ue_dec.v
../../../rtl/ue/dw_ue_place.v
../../../rtl/ue/dw_ue_pred.v
../../../rtl/ue/dw_ue_move.v
../../../rtl/ue/dw_ue_chain.v
../../../rtl/ue/dw_ue_rst.v
../../../rtl/ue/dw_ue_tok.v
../../../rtl/ue/dw_ue_cpl.v
../../../rtl/ue/dw_ue_shio.v
../../../rtl/ue/dw_ue_rewrite.v
../../../rtl/ue/dw_ue_issue.v
../../../rtl/ue/dw_ue_seq.v
../../../rtl/ue/dw_ue_exec.v
../../../rtl/ue/dw_ue.v
