# ============================================================================
# timing.tcl: slow-corner setup report of the synthesized row
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set report_file $::env(REPORTS_DIR)/row_setup.rpt
set summary_file $::env(REPORTS_DIR)/row_summary.txt

# Full report of the worst paths
report_checks -path_delay max -corner $corner -group_path_count 5 \
  -format full_clock_expanded -fields {slew cap fanout} -digits 1 > $report_file

# Worst path
set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 1]
if { [llength $paths] == 0 } {
  error "no constrained setup path at corner $corner"
}
set path [lindex $paths 0]
set slack [get_property $path slack]
set start [get_full_name [get_property $path startpoint]]
set end [get_full_name [get_property $path endpoint]]

# Cell count
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}

set summary [open $summary_file w]
puts $summary [format "%-20s %s" "corner" $corner]
puts $summary [format "%-20s %.1f ps" "clock period" [get_property [get_clocks clk] period]]
puts $summary [format "%-20s %.1f ps" "worst setup slack" $slack]
puts $summary [format "%-20s %s" "startpoint" $start]
puts $summary [format "%-20s %s" "endpoint" $end]
puts $summary [format "%-20s %d" "cells" $cells]
puts $summary [format "%-20s %d" "macros" $macros]
close $summary
