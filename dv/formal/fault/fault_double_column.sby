# ============================================================================
# fault_double_column.sby: double-bit faults meeting column writes of their word
# ============================================================================

[options]
mode bmc
# Depth 13 checks the lookups of steps 0 and 1, and the step 1 lookup
# reads every stage after a column write of step 0. Depth 14 passed, but
# too close to the CI timeout.
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang -DDW_ACL_CFG_PROOF -G DOUBLE=1 -G COLUMN=1 dw_ram_col.v dw_secded_enc.v dw_secded_dec.v dw_secded_col.v dw_bv.v dw_bv_row.v dw_bv_stage.v dw_bv_valid.v dw_pr.v dw_pr_tree.v dw_fault_count.sv dw_fault_dec_pair.sv dw_fault_array_miter.sv fault_array.sv --top fault_array
prep -flatten -top fault_array
# The faulty copy's decoders give way to the decoder lemma
cutpoint w:u_miter.g_copy?1?.u_bv.*.u_dec.data_out w:u_miter.g_copy?1?.u_bv.*.u_dec.double_error
# The faulty copy's check registers take their flips from the harness
cutpoint w:u_miter.g_copy?1?.u_bv.*.bv_check_q
# Uninitialized registers take a free initial value before any
# optimization. opt folds a register that never changes to x, and
# setundef would then give it a new value at each use and cycle.
async2sync
formalff -clk2ff -ff2anyinit
# Undefined bits of the mapped shifts become free inputs
memory_map -formal
techmap
setundef -undriven -anyseq
setundef -anyseq

[files]
fault_array.sv
../fault_common/dw_fault_array_miter.sv
../fault_common/dw_ram_col.v
../fault_common/dw_fault_count.sv
../fault_common/dw_fault_dec_pair.sv
../../../rtl/common/dw_secded_enc.v
../../../rtl/common/dw_secded_dec.v
../../../rtl/common/dw_secded_col.v
../../../rtl/bv/dw_bv.v
../../../rtl/bv/dw_bv_row.v
../../../rtl/bv/dw_bv_stage.v
../../../rtl/bv/dw_bv_valid.v
../../../rtl/bv/dw_bv_ops.vh
../../../rtl/pr/dw_pr.v
../../../rtl/pr/dw_pr_tree.v
../../../rtl/include/dw_acl_defs.vh
../../../rtl/include/dw_acl_cfg_proof.vh
../../../rtl/include/dw_acl_cfg_small.vh
../../../rtl/include/dw_acl_cfg_full.vh
