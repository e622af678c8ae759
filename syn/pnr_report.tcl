# Sign-off figures of the routed design, run by the flow's make run target
source $::env(SCRIPTS_DIR)/load.tcl
# The final layout with the constraints of the fill step, which the flow
# copies to 6_final.sdc only when its own report passes
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]
set failures 0

proc note {line} {
  global summary
  puts $line
  puts $summary $line
}

# The flow writes no parasitics for a layout with shorts, so the extraction
# hook of the caller (PNR_EXTRACT_TCL) extracts it anyway, and the run fails
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} elseif {[info exists ::env(PNR_EXTRACT_TCL)]} {
  source $::env(PNR_EXTRACT_TCL)
  note "parasitics extracted from a layout with connection faults"
  incr failures
} else {
  error "no parasitics: $spef is missing"
}

# Worst setup and hold path into each clock at each corner
note [format "%-16s %-6s %-6s %10s  %s" clock corner check slack_ps "start -> end"]
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -to $clock -corner $corner \
        -group_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        note [format "%-16s %-6s %-6s %10s  %s" $name $corner $check none "no path found"]
        incr failures
        continue
      }
      set end [lindex $ends 0]
      set slack [get_property $end slack]
      set start [get_full_name [get_property $end startpoint]]
      set finish [get_full_name [get_property $end endpoint]]
      note [format "%-16s %-6s %-6s %10.1f  %s -> %s" $name $corner $check $slack $start $finish]
      if {$slack < 0} {
        incr failures
      }
    }
  }
}

# Router DRC count, from the report the router wrote at its last pass
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file]
  set drc_count [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
} else {
  set drc_count "missing report"
  incr failures
}
note "router DRC violations: $drc_count"
if {$drc_count ne "missing report" && $drc_count > 0} {
  incr failures
}

# Opens and dead ends by metal
set wiring_faults [check_wiring]
note "wiring faults (opens, dead ends): $wiring_faults"
if {$wiring_faults > 0} {
  incr failures
}

note "failed checks: $failures"
close $summary
if {$failures > 0} {
  exit 1
}
