# ============================================================================
# corners.tcl: per-corner timing and routing summary of a layout
# ============================================================================

# The routed design is timed with the constraint file itself, not with the
# copy that the flow wrote at its last step.
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics at $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set summary_file $::env(REPORTS_DIR)/pnr_corners.txt

# ============================================================================
# Timing
# ============================================================================

proc slack_pair {corner delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
  if { [llength $paths] == 0 } {
    error "no constrained $delay path at corner $corner"
  }
  set worst [sta::worst_slack -corner $corner -$delay]
  set total [sta::total_negative_slack -corner $corner -$delay]
  return [list $worst $total]
}

foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 3 \
    -format full_clock_expanded -fields {slew cap fanout} -digits 1 \
    > $::env(REPORTS_DIR)/pnr_setup_[string tolower $corner].rpt
  report_checks -path_delay min -corner $corner -group_path_count 3 \
    -format full_clock_expanded -fields {slew cap fanout} -digits 1 \
    > $::env(REPORTS_DIR)/pnr_hold_[string tolower $corner].rpt
}

# Write pins of the register-file macros, timed on the inverted clock
set write_pins {}
set macro_cells [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile_*" *]
foreach pin [get_pins -quiet -of_objects $macro_cells -filter "direction == input"] {
  if { [regexp {/w(en|addr|data|mask)_in(\[[0-9]+\])?$} [get_full_name $pin]] } {
    lappend write_pins $pin
  }
}

proc write_slack {corner} {
  global write_pins
  set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 1 \
    -to $write_pins]
  if { [llength $paths] == 0 } {
    error "no constrained path to the register-file write pins at corner $corner"
  }
  return [get_property [lindex $paths 0] slack]
}

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# ============================================================================
# Port delays
# ============================================================================

# Every data input and every output must carry its own minimum and maximum
# delay. The constraints as read are written out and parsed, because STA has
# no query for the delays set on a port.
set port_sdc $::env(REPORTS_DIR)/pnr_ports.sdc
write_sdc -no_timestamp $port_sdc

proc port_delays {file command} {
  set found [dict create]
  set channel [open $file r]
  while { [gets $channel line] >= 0 } {
    if { ![string match "$command *" $line] } {
      continue
    }
    if { ![regexp {\[get_ports \{([^\}]*)\}\]$} $line -> names] } {
      error "cannot read the ports of: $line"
    }
    set kinds {min max}
    if { [string first " -min " $line] >= 0 } {
      set kinds {min}
    } elseif { [string first " -max " $line] >= 0 } {
      set kinds {max}
    }
    foreach name $names {
      foreach kind $kinds {
        dict set found $name $kind 1
      }
    }
  }
  close $channel
  return $found
}

proc ports_without_delay {ports found} {
  set missing 0
  foreach port $ports {
    set name [get_full_name $port]
    foreach kind {min max} {
      if { ![dict exists $found $name $kind] } {
        incr missing
      }
    }
  }
  return $missing
}

set input_ports  [all_inputs -no_clocks]
set output_ports [all_outputs]
set inputs_missing [ports_without_delay $input_ports [port_delays $port_sdc set_input_delay]]
set outputs_missing [ports_without_delay $output_ports [port_delays $port_sdc set_output_delay]]

# ============================================================================
# Summary
# ============================================================================

set summary [open $summary_file w]
puts $summary [format "%-24s %s" "design" $::env(DESIGN_NAME)]
puts $summary [format "%-24s %.1f" "clock period" [get_property [get_clocks clk] period]]
foreach corner {WC BC} {
  lassign [slack_pair $corner max] worst total
  puts $summary [format "%-24s %.1f %.1f" "setup $corner" $worst $total]
  lassign [slack_pair $corner min] worst total
  puts $summary [format "%-24s %.1f %.1f" "hold $corner" $worst $total]
}
if { [llength $write_pins] > 0 } {
  puts $summary [format "%-24s %d" "register-file macros" [llength $macro_cells]]
  puts $summary [format "%-24s %.1f" "write half-cycle WC" [write_slack WC]]
}
puts $summary [format "%-24s %d %d" "ports in out" [llength $input_ports] [llength $output_ports]]
puts $summary [format "%-24s %d" "missing input delays" $inputs_missing]
puts $summary [format "%-24s %d" "missing output delays" $outputs_missing]
puts $summary [format "%-24s %d" "unrouted nets" $unrouted]
close $summary
