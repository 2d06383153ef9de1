# ============================================================================
# constraint.sdc: layout runs at 425 MHz
# ============================================================================

# Clock and port delays are those of the full-size synthesis constraints.
set clk_period      2353
set in_delay_max    [expr {$clk_period * 0.20}]
set in_delay_min    [expr {$clk_period * 0.05}]
set out_delay_max   [expr {$clk_period * 0.20}]
set out_delay_min   [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Register-file write clock
# ----------------------------------------------------------------------------

# Each 1R1W RAM wrapper of the block writes its macros on the inverted clock,
# so the path from its write registers to the macro pins has half a cycle.
# The array stage and the row encoder have no such RAM. The synthesis
# constraints declare a generated clock on the inverter output for its own
# path group. It is left out here, because clock tree synthesis first clones
# that inverter next to its loads and deletes the pin the clock is declared
# on, which crashes the clock tree step. The half-cycle paths are timed
# without it, against the falling edge of clk through the inverter.

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

# The logic that drives and takes these ports sits on a clock tree like the
# layout's own, so port delays count from the clock at one register's clock
# pin, not from the ideal clock at the port. Counted from the port, the
# tree's insertion delay (about 150 ps in the stage) falls on the hold check
# of every input, and hold repair of the stage ran out of buffers.
set data_inputs   [all_inputs -no_clocks]
set reference_pin [lindex [all_registers -rise_clock clk -edge_triggered -clock_pins] 0]

set_input_delay  -max $in_delay_max  -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay  -min $in_delay_min  -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $out_delay_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $out_delay_min -clock clk -reference_pin $reference_pin [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# In the block the reset input only reaches the asynchronous pins of the
# reset synchronizer, which exists because that input is not timed. The
# synchronized reset keeps its recovery and removal checks. The stage and
# encoder wrappers have no synchronizer, and there the reset input stands
# in for the synchronized reset and stays timed.
set reset_sync_cells [get_cells -quiet -hierarchical *rst_sync*]
if { [llength $reset_sync_cells] > 0 } {
  set_false_path -from [get_ports rst_n]
}
