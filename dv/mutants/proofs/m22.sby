# ============================================================================
# m22.sby: equivalence of mutant 22 from reset at the proof size
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -DDW_ACL_CFG_PROOF dw_secded_enc.v dw_secded_dec.v dw_secded_pick.v
read_verilog -DDW_ACL_CFG_PROOF gold.v
rename dw_ss gold
read_verilog -DDW_ACL_CFG_PROOF mutant.v
rename dw_ss mutant
read_verilog -DDW_ACL_CFG_PROOF -formal -sv m22.sv
prep -top m22

[files]
gold.v ../../../gold/rtl/ss/dw_ss.v
mutant.v ../../../rtl/ss/dw_ss.v
m22.sv
../../../rtl/common/dw_secded_enc.v
../../../rtl/common/dw_secded_dec.v
../../../rtl/common/dw_secded_pick.v
../../../rtl/include/dw_acl_defs.vh
../../../rtl/include/dw_acl_cfg_proof.vh
../../../rtl/include/dw_acl_cfg_small.vh
../../../rtl/include/dw_acl_cfg_full.vh
