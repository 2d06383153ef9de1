# ============================================================================
# m29.sby: equivalence of mutant 29 from reset at the proof size
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DDW_ACL_CFG_PROOF -v mutant=mutant.v gold.v dw_ue.v dw_ue_exec.v dw_ue_cmd.v dw_ue_rewrite.v dw_ue_issue.v dw_ue_tok.v dw_ue_place.v dw_ue_cpl.v dw_ue_penc.v dw_secded_enc.v dw_secded_dec.v dw_secded_pick.v dw_ue_bind.v dw_ue_dec.v dw_ue_chain.v dw_ue_shio.v dw_ue_move.v dw_ue_pred.v dw_ue_rst.v m29.sv --top m29_config
prep -top m29

[files]
gold.v ../../../gold/rtl/ue/dw_ue_seq.v
mutant.v ../../../rtl/ue/dw_ue_seq.v
../../../rtl/ue/dw_ue_exec.v
../../../rtl/ue/dw_ue_rewrite.v
../../../rtl/ue/dw_ue_issue.v
m29.sv
ue_ports.svh
ue_gold.svh
../../../rtl/ue/dw_ue.v
../../../rtl/ue/dw_ue_cmd.v
../../../rtl/ue/dw_ue_tok.v
../../../rtl/ue/dw_ue_place.v
../../../rtl/ue/dw_ue_cpl.v
../../../rtl/ue/dw_ue_penc.v
../../../rtl/common/dw_secded_enc.v
../../../rtl/common/dw_secded_dec.v
../../../rtl/common/dw_secded_pick.v
../../../rtl/ue/dw_ue_bind.v
../../../rtl/ue/dw_ue_dec.v
../../../rtl/ue/dw_ue_chain.v
../../../rtl/ue/dw_ue_shio.v
../../../rtl/ue/dw_ue_move.v
../../../rtl/ue/dw_ue_pred.v
../../../rtl/ue/dw_ue_rst.v
../../../rtl/ue/dw_ue_defs.vh
../../../rtl/include/dw_acl_defs.vh
../../../rtl/include/dw_acl_cfg_proof.vh
../../../rtl/include/dw_acl_cfg_small.vh
../../../rtl/include/dw_acl_cfg_full.vh
