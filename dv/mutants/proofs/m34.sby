# ============================================================================
# m34.sby: equivalence of mutant 34 from reset
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -v mutant=mutant.v gold.v m34.sv --top m34_config
prep -top m34

[files]
gold.v ../../../gold/rtl/sr/dw_sr_inj.v
mutant.v ../../../rtl/sr/dw_sr_inj.v
m34.sv
../../../rtl/sr/dw_sr_defs.vh
../../../rtl/include/dw_acl_defs.vh
../../../rtl/include/dw_acl_cfg_proof.vh
../../../rtl/include/dw_acl_cfg_small.vh
../../../rtl/include/dw_acl_cfg_full.vh
