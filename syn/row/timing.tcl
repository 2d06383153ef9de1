# ============================================================================
# timing.tcl: setup and hold reports of the synthesized row
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/row_setup.rpt
set hold_file $::env(REPORTS_DIR)/row_hold.rpt
set summary_file $::env(REPORTS_DIR)/row_summary.txt

proc worst_path {corner delay args} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
    -sort_by_slack {*}$args]
  if { [llength $paths] == 0 } {
    error "no constrained $delay path at corner $corner"
  }
  return [lindex $paths 0]
}

proc path_line {summary label path} {
  puts $summary [format "%-28s %.1f ps" $label [get_property $path slack]]
  puts $summary [format "%-28s %s" "  from" [get_full_name [get_property $path startpoint]]]
  puts $summary [format "%-28s %s" "  to" [get_full_name [get_property $path endpoint]]]
}

# Full reports of the worst paths
report_checks -path_delay max -corner WC -group_path_count 5 \
  -format full_clock_expanded -fields {slew cap fanout} -digits 1 > $report_file
report_checks -path_delay min -corner BC -group_path_count 5 \
  -format full_clock_expanded -fields {slew cap fanout} -digits 1 > $hold_file

# Cell count
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}

# Area from the synthesis statistics
set area ""
set stat [open $::env(REPORTS_DIR)/synth_stat.txt r]
while { [gets $stat line] >= 0 } {
  regexp {Chip area for top module .*: ([0-9.]+)} $line -> area
}
close $stat

set summary [open $summary_file w]
puts $summary [format "%-28s %.1f ps" "clock period" [get_property [get_clocks clk] period]]
foreach corner {WC BC} {
  path_line $summary "setup slack, $corner" [worst_path $corner max]
  path_line $summary "hold slack, $corner" [worst_path $corner min]
}
puts $summary [format "%-28s %d" "cells" $cells]
puts $summary [format "%-28s %d" "macros" $macros]
puts $summary [format "%-28s %.0f um^2" "area" $area]
close $summary
