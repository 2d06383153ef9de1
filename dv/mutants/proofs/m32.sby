# ============================================================================
# m32.sby: equivalence of mutant 32 at every width up to 256
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -v mutant=mutant.v gold.v m32.sv --top m32_config
prep -top m32
flatten
opt -full

[files]
gold.v ../../../gold/rtl/common/dw_secded_enc.v
mutant.v ../../../rtl/common/dw_secded_enc.v
m32.sv
