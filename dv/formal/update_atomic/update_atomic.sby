# ============================================================================
# update_atomic.sby: old-or-new answers under free commands
# ============================================================================

[options]
mode bmc
# Step 90 holds the first watched result that can differ from the old
# table, and its query does not finish. Every earlier step is checked.
depth 90
vcd_sim on

[engines]
abc bmc3

[script]
read_slang -DDW_ACL_CFG_PROOF -G FREE_CMDS=1 rtl/common/dw_secded_enc.v rtl/common/dw_secded_col.v rtl/common/dw_secded_pick.v rtl/common/dw_ram_1p.v rtl/common/dw_req_copy.v rtl/common/dw_ram_1p_split.v rtl/common/dw_ram_1r1w.v rtl/common/dw_ram_col.v rtl/common/dw_fifo_sync.v dw_secded_dec.v -f rtl/ss/ss.f -f rtl/bv/bv.f -f rtl/pr/pr.f -f rtl/at/at.f -f rtl/sh/sh.f -f rtl/ue/ue.f +incdir+rtl/include fv_update_env.sv fv_update_atomic.sv --top fv_update_atomic
prep -flatten -top fv_update_atomic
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
fv_update_atomic.sv
