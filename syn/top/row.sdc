# ============================================================================
# row.sdc: one array row for its extracted timing model
# ============================================================================

# The model carries the delays inside the row, so the ports get no external
# delay here. The block constraints add them at the top.
create_clock -name clk -period 2353 [get_ports clk]

# Reset goes to asynchronous pins only, and has no buffer tree before
# placement
set_false_path -from [get_ports rst_n]
