# ============================================================================
# constraint.sdc: full-size block at 425 MHz
# ============================================================================

set clk_period      2353
set in_delay_max    [expr {$clk_period * 0.20}]
set in_delay_min    [expr {$clk_period * 0.05}]
set out_delay_max   [expr {$clk_period * 0.20}]
set out_delay_min   [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Register-file write clock
# ----------------------------------------------------------------------------

# Each 1R1W RAM wrapper writes its macros on the inverted clock, so the path
# from its write registers to the macro pins has half a cycle. The clock is
# declared on the inverter outputs so that the path group clk_wr shows it.
set wr_clk_nets    [get_nets -of_objects [get_pins -hierarchical */wclk]]
set wr_clk_drivers [get_pins -of_objects $wr_clk_nets -filter "direction == output"]
create_generated_clock -name clk_wr -source [get_ports clk] -divide_by 1 -invert $wr_clk_drivers

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# The reset input only reaches the asynchronous pins of the reset
# synchronizer, so it has no clocked path.
set_false_path -from [get_ports rst_n]

# Before placement the synchronized reset drives every register without a
# buffer tree, so recovery and removal are not checked on this netlist. A
# placed design needs its own constraint for them. Data pins fed by the
# reset stay timed.
set_false_path -to [all_registers -async_pins]
