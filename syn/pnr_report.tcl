# Sign-off figures of the routed design, run by the flow's make run target
source $::env(SCRIPTS_DIR)/load.tcl
# The final layout with the constraints of the fill step, which the flow
# copies to 6_final.sdc only when its own report passes
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]

proc note {line} {
  global summary
  puts $line
  puts $summary $line
}

# The flow writes no parasitics for a layout with shorts, so the extraction
# hook of the caller (PNR_EXTRACT_TCL) extracts it anyway, and the summary
# says so
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  note "parasitics: flow"
} elseif {[info exists ::env(PNR_EXTRACT_TCL)]} {
  source $::env(PNR_EXTRACT_TCL)
  note "parasitics: extracted despite connection faults"
} else {
  error "no parasitics: $spef is missing"
}

# Period of each clock, ps
foreach clock [all_clocks] {
  note [format "clock %s %.1f" [get_name $clock] [get_property $clock period]]
}

# Worst setup and hold path into each clock at each corner, slack in ps
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -to $clock -corner $corner \
        -group_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        note [format "path %s %s %s none" $name $corner $check]
        continue
      }
      set end [lindex $ends 0]
      note [format "path %s %s %s %.1f %s %s" $name $corner $check [get_property $end slack] \
        [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
    }
  }
}

# Router DRC count, from the report the router wrote at its last pass
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file]
  note "router drc violations: [regexp -all -line {^\s*violation type:} [read $handle]]"
  close $handle
} else {
  note "router drc violations: missing report"
}

# Nets of two or more pins without a wire, and opens and dead ends by metal
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
note "unrouted nets: $unrouted"
note "wiring faults: [check_wiring]"

# Cells, macros and area, um^2. Fill, decap and tap cells are counted apart.
set dbu [$block getDefUnits]
set cells 0
set physical 0
set macros 0
set cell_area 0.0
set physical_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] / double($dbu) * [$master getHeight] / double($dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    incr physical
    set physical_area [expr {$physical_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set die [$block getDieArea]
note "standard cells: $cells"
note "fill and tap cells: $physical"
note "macros: $macros"
note [format "area: cells %.1f fill %.1f macros %.1f core %.1f die %.1f" $cell_area $physical_area \
  $macro_area [expr {[$core dx] / double($dbu) * [$core dy] / double($dbu)}] \
  [expr {[$die dx] / double($dbu) * [$die dy] / double($dbu)}]]
close $summary
