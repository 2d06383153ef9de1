# ============================================================================
# elab.ys: structural checks after read_slang of the whole block
# ============================================================================

# The caller reads the design with read_slang first.

hierarchy -check -top dw_acl_top
proc

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Register initial values, which synthesis drops
select -assert-none a:init

# Combinational loops, undriven and multiply driven nets, across hierarchy
flatten
opt_clean
check -assert
