# ============================================================================
# update_bound_full_modify14.sby: update time of a full modify of rule 14
# ============================================================================

[options]
mode bmc
depth 1158
vcd_sim on

[engines]
abc bmc3

[script]
read_slang -DDW_ACL_CFG_PROOF -G PRELOAD=15 -G PROGRAM=1 -G FREE_CMDS=1 -G ONLY_KIND=2 -G ONLY_RID=14 -G LATE_CHECK=1 -G LIMIT=335 -G WATCH_BEAT=17 -G CHECK_BY=1156 rtl/common/dw_secded_enc.v rtl/common/dw_secded_col.v rtl/common/dw_secded_pick.v rtl/common/dw_ram_1p.v rtl/common/dw_req_copy.v rtl/common/dw_ram_1p_split.v rtl/common/dw_ram_1r1w.v rtl/common/dw_ram_col.v rtl/common/dw_fifo_sync.v dw_secded_dec.v -f rtl/ss/ss.f -f rtl/bv/bv.f -f rtl/pr/pr.f -f rtl/at/at.f -f rtl/sh/sh.f -f rtl/ue/ue.f +incdir+rtl/include fv_update_env.sv fv_update_bound.sv --top fv_update_bound
prep -flatten -top fv_update_bound
# The AIGER writer takes no x, so the undefined bits left by memory and
# shift mapping become free inputs
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl ../../../rtl
../update_env/fv_update_env.sv
../update_env/dw_secded_dec.v
fv_update_bound.sv
