# ============================================================================
# update_bound_moves.sby: update time of a free command that can move rules
# ============================================================================

[options]
mode bmc
depth 410
vcd_sim on

[engines]
abc bmc3

[script]
read_slang -DDW_ACL_CFG_PROOF -G PRELOAD=5 -G FREE_CMDS=1 -G LIMIT=110 -G WATCH_BEAT=7 -G CHECK_BY=408 rtl/common/dw_secded_enc.v rtl/common/dw_secded_col.v rtl/common/dw_secded_pick.v rtl/common/dw_ram_1p.v rtl/common/dw_req_copy.v rtl/common/dw_ram_1p_split.v rtl/common/dw_ram_1r1w.v rtl/common/dw_ram_col.v rtl/common/dw_fifo_sync.v dw_secded_dec.v -f rtl/ss/ss.f -f rtl/bv/bv.f -f rtl/pr/pr.f -f rtl/at/at.f -f rtl/sh/sh.f -f rtl/ue/ue.f +incdir+rtl/include fv_update_env.sv fv_update_bound.sv --top fv_update_bound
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
