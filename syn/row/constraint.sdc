# ============================================================================
# constraint.sdc: one array row and its encoder at 425 MHz
# ============================================================================

current_design dw_syn_row

set clk_name     clk
set clk_period   2353
set clk_io_pct   0.2

create_clock -name $clk_name -period $clk_period [get_ports clk]

# Port timing
set_input_delay  [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]

# The reset net has no buffer tree before placement, so its recovery and
# removal checks are left to the placed design and only data pins are timed.
set_false_path -from [get_ports rst_n]
