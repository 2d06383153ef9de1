# ============================================================================
# fault_single_action_reach.sby: cover run of the single-bit action proof
# ============================================================================

[options]
mode cover
depth 6

[engines]
smtbmc yices

[script]
read_slang -DDW_ACL_CFG_PROOF -G DOUBLE=0 dw_ram_1r1w.v dw_secded_enc.v dw_secded_dec.v dw_at.v dw_fault_count.sv dw_fault_dec_pair.sv dw_fault_action_miter.sv fault_action.sv --top fault_action
prep -flatten -top fault_action
# The faulty copy's decoders give way to the decoder lemma
cutpoint w:u_miter.g_copy?1?.u_at.u_dec.data_out w:u_miter.g_copy?1?.u_at.u_dec.double_error

[files]
fault_action.sv
../fault_common/dw_fault_action_miter.sv
../fault_common/dw_ram_1r1w.v
../fault_common/dw_fault_count.sv
../fault_common/dw_fault_dec_pair.sv
../../../rtl/common/dw_secded_enc.v
../../../rtl/common/dw_secded_dec.v
../../../rtl/at/dw_at.v
../../../rtl/include/dw_acl_defs.vh
../../../rtl/include/dw_acl_cfg_proof.vh
../../../rtl/include/dw_acl_cfg_small.vh
../../../rtl/include/dw_acl_cfg_full.vh
