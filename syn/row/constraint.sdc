# ============================================================================
# constraint.sdc: one array row and its encoder at 425 MHz
# ============================================================================

current_design dw_syn_row

set clk_period      2353
set in_delay_max    [expr {$clk_period * 0.20}]
set in_delay_min    [expr {$clk_period * 0.05}]
set out_delay_max   [expr {$clk_period * 0.20}]
set out_delay_min   [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]

# Port timing
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]

# The reset net has no buffer tree before placement, so its recovery and
# removal checks are left to the placed design and only data pins are timed.
set_false_path -from [get_ports rst_n]
