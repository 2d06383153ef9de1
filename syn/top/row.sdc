# ============================================================================
# row.sdc: one array row for its extracted timing model
# ============================================================================

# The model carries the delays inside the row, so the ports get no external
# delay here. The block constraints add them at the top.
create_clock -name clk -period 2353 [get_ports clk]

# Stage register files are written on the inverted clock (see constraint.sdc)
set wr_clk_nets    [get_nets -of_objects [get_pins -hierarchical */wclk]]
set wr_clk_drivers [get_pins -of_objects $wr_clk_nets -filter "direction == output"]
create_generated_clock -name clk_wr -source [get_ports clk] -divide_by 1 -invert $wr_clk_drivers

# Reset goes to asynchronous pins only, and has no buffer tree before
# placement
set_false_path -from [get_ports rst_n]
