# ============================================================================
# timing.tcl: OpenSTA timing of the synthesized block
# ============================================================================

# ACL_STEP row times one row and writes its extracted models, ACL_STEP top
# times the block with those models in place of the 16 rows.

set syn_dir     [file dirname [file normalize [info script]]]
set step        $::env(ACL_STEP)
set netlist     $::env(ACL_NETLIST)
set reports     $::env(ACL_REPORTS)
set row_modules {dw_bv_row dw_bv_stage}

# ============================================================================
# Helpers
# ============================================================================

proc worst_path {scene delay {to ""}} {
  if { $to eq "" } {
    set paths [find_timing_paths -scenes $scene -path_delay $delay -group_path_count 1 \
      -sort_by_slack]
  } else {
    set paths [find_timing_paths -scenes $scene -path_delay $delay -group_path_count 1 \
      -sort_by_slack -to $to]
  }
  if { [llength $paths] == 0 } {
    error "no constrained $delay path at scene $scene"
  }
  return [lindex $paths 0]
}

proc path_line {summary label path} {
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $summary [format "%-28s %9.1f ps" $label $slack]
  puts $summary [format "%-28s %s" "  from" $start]
  puts $summary [format "%-28s %s" "  to" $end]
}

proc check_write_clock {} {
  set clocks [get_clocks -quiet clk_wr]
  if { [llength $clocks] == 0 || [llength [get_property $clocks sources]] == 0 } {
    error "the inverted write clock clk_wr has no source pins"
  }
  return [llength [get_property $clocks sources]]
}

# Netlist without the row and stage modules, whose instances then bind to
# the extracted row model
proc strip_modules {source target modules} {
  set input [open $source r]
  set output [open $target w]
  set skipping 0
  while { [gets $input line] >= 0 } {
    if { !$skipping && [regexp {^module\s+([A-Za-z_][A-Za-z0-9_$]*)\s*\(} $line -> name] } {
      if { [lsearch -exact $modules $name] >= 0 } {
        set skipping 1
      }
    }
    if { !$skipping } {
      puts $output $line
    } elseif { [regexp {^endmodule} $line] } {
      set skipping 0
    }
  }
  close $input
  close $output
}

# ============================================================================
# Libraries
# ============================================================================

define_corners WC BC
foreach scene {WC BC} {
  foreach lib $::env(${scene}_LIB_FILES) {
    read_liberty -corner $scene $lib
  }
  if { $step eq "top" } {
    read_liberty -corner $scene $reports/dw_bv_row_[string tolower $scene].lib
  }
}

# ============================================================================
# Row
# ============================================================================

if { $step eq "row" } {
  read_verilog $netlist
  link_design dw_bv_row
  read_sdc $syn_dir/row.sdc

  report_checks -scenes WC -path_delay max -group_path_count 5 -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1 > $reports/row_setup.rpt
  report_checks -scenes BC -path_delay min -group_path_count 5 -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1 > $reports/row_hold.rpt

  set summary [open $reports/row_summary.txt w]
  puts $summary [format "%-28s %s" "design" "dw_bv_row, reg to reg"]
  foreach scene {WC BC} {
    path_line $summary "setup slack, $scene" [worst_path $scene max]
    path_line $summary "hold slack, $scene" [worst_path $scene min]
  }
  close $summary

  foreach scene {WC BC} {
    set name [string tolower $scene]
    write_timing_model -scene $scene -library_name dw_bv_row_$name -cell_name dw_bv_row \
      $reports/dw_bv_row_$name.lib
  }
}

# ============================================================================
# Block
# ============================================================================

if { $step eq "top" } {
  strip_modules $netlist $reports/dw_acl_top_rows_as_models.v $row_modules
  read_verilog $reports/dw_acl_top_rows_as_models.v
  link_design dw_acl_top
  read_sdc $syn_dir/constraint.sdc
  set write_sources [check_write_clock]

  set row_cells [get_cells -hierarchical -filter "ref_name == dw_bv_row" *]
  if { [llength $row_cells] == 0 } {
    error "no row model is bound in the block"
  }

  report_checks -scenes WC -path_delay max -group_path_count 5 -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1 > $reports/top_setup.rpt
  report_checks -scenes BC -path_delay min -group_path_count 5 -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1 > $reports/top_hold.rpt
  foreach scene {WC BC} {
    set name [string tolower $scene]
    report_checks -scenes $scene -path_delay max -group_path_count 200 -endpoint_path_count 1 \
      -slack_max 0 -format end > $reports/top_setup_failing_$name.rpt
    report_checks -scenes $scene -path_delay min -group_path_count 200 -endpoint_path_count 1 \
      -slack_max 0 -format end > $reports/top_hold_failing_$name.rpt
  }

  set summary [open $reports/top_summary.txt w]
  puts $summary [format "%-28s %s" "design" "dw_acl_top, rows as extracted models"]
  puts $summary [format "%-28s %d" "row models" [llength $row_cells]]
  puts $summary [format "%-28s %d" "write clock sources" $write_sources]
  foreach scene {WC BC} {
    path_line $summary "setup slack, $scene" [worst_path $scene max]
    path_line $summary "hold slack, $scene" [worst_path $scene min]
  }
  path_line $summary "write half-cycle slack, WC" [worst_path WC max [get_clocks clk_wr]]
  close $summary
}
