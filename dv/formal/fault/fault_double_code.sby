# ============================================================================
# fault_double_code.sby: SECDED decoder lemma, combinational
# ============================================================================

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DDW_ACL_CFG_PROOF -G DOUBLE=1 dw_secded_enc.v dw_secded_dec.v dw_fault_count.sv dw_fault_dec_pair.sv dw_fault_code_width.sv fault_code.sv --top fault_code
prep -flatten -top fault_code

[files]
fault_code.sv
../fault_common/dw_fault_code_width.sv
../fault_common/dw_fault_count.sv
../fault_common/dw_fault_dec_pair.sv
../../../rtl/common/dw_secded_enc.v
../../../rtl/common/dw_secded_dec.v
../../../rtl/include/dw_acl_defs.vh
../../../rtl/include/dw_acl_cfg_proof.vh
../../../rtl/include/dw_acl_cfg_small.vh
../../../rtl/include/dw_acl_cfg_full.vh
