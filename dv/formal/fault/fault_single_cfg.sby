# ============================================================================
# fault_single_cfg.sby: single-bit faults in the configuration registers
# ============================================================================

[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
read_slang -DDW_ACL_CFG_PROOF -G DOUBLE=0 dw_secded_enc.v dw_secded_dec.v dw_rg_first.v dw_rg_cfg_word.v dw_rg_cfg.v dw_fault_count.sv dw_fault_dec_pair.sv dw_fault_cfg_miter.sv fault_cfg.sv --top fault_cfg
prep -flatten -top fault_cfg
# The faulty copy's decoders give way to the decoder lemma
cutpoint w:u_miter.g_copy?1?.u_cfg.*.u_dec.data_out w:u_miter.g_copy?1?.u_cfg.*.u_dec.double_error

[files]
fault_cfg.sv
../fault_common/dw_fault_cfg_miter.sv
../fault_common/dw_fault_count.sv
../fault_common/dw_fault_dec_pair.sv
../../../rtl/common/dw_secded_enc.v
../../../rtl/common/dw_secded_dec.v
../../../rtl/rg/dw_rg_first.v
../../../rtl/rg/dw_rg_cfg_word.v
../../../rtl/rg/dw_rg_cfg.v
../../../rtl/include/dw_acl_defs.vh
../../../rtl/include/dw_acl_cfg_proof.vh
../../../rtl/include/dw_acl_cfg_small.vh
../../../rtl/include/dw_acl_cfg_full.vh
