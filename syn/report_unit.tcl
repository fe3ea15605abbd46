# Layout figures of one unit
source $::env(SCRIPTS_DIR)/load.tcl

# Load the finished layout, or the global route with STAGE=grt
# A global route keeps only its guides in the results, so the routing is run
# again on the saved database to get its parasitics back.
set stage finish
if {[info exists ::env(STAGE)] && $::env(STAGE) ne ""} {
  set stage $::env(STAGE)
}
if {$stage eq "finish"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set report $::env(REPORTS_DIR)/6_unit.rpt
} elseif {$stage eq "grt"} {
  load_design 5_1_grt.odb 5_1_grt.sdc
  set route_args {}
  if {[info exists ::env(GLOBAL_ROUTE_ARGS)]} {
    set route_args $::env(GLOBAL_ROUTE_ARGS)
  }
  global_route {*}$route_args
  estimate_parasitics -global_routing
  set report $::env(REPORTS_DIR)/5_unit.rpt
} else {
  error "report_unit: no report for stage $stage"
}

# Read the constraints again, because the SDC that the flow writes after synthesis
# drops the preset and clear arcs and the reset assertion bounds of the cdc run
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

set out [open $report w]
set failures {}
proc emit {line} {
  global out
  puts $line
  puts $out $line
}
proc slurp {path} {
  if {![file exists $path]} {
    error "report_unit: missing $path"
  }
  set file [open $path]
  set text [read $file]
  close $file
  return $text
}

# Read cells and area from the synthesis report
set stat [slurp $::env(REPORTS_DIR)/synth_stat.txt]
if {![regexp -line {^\s+(\d+)\s+\S+\s+cells$} $stat -> cells] ||
    ![regexp -line {Chip area for module '\\[^']+': ([0-9.]+)$} $stat -> area]} {
  error "report_unit: no cell count or area in synth_stat.txt"
}
emit [format "synthesis cells %d area %.1f um2" $cells $area]

# Count the placed cells and their area, without fillers and tap cells
set block [ord::get_db_block]
set placed 0
set placed_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && [$master getType] ni {CORE_SPACER CORE_WELLTAP}} {
    incr placed
    set placed_area [expr {$placed_area + [$master getWidth] * [$master getHeight]}]
  }
}
set dbu [$block getDefUnits]
emit [format "layout cells %d area %.1f um2" $placed [expr {$placed_area / $dbu / $dbu}]]

# Check setup and hold at both corners
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack -$delay -corner $corner]
    emit [format "%s %s worst slack %.1f ps" $check $corner $slack]
    if {$slack < 0} {
      lappend failures "$check at $corner"
    }
  }
}

# Check the reset assertion into each side of the crossing
if {[info exists sta_preset_clear_arcs_enabled] && $sta_preset_clear_arcs_enabled} {
  foreach reset {rst_core_n rst_rx_n} {
    foreach corner {WC BC} {
      set path [find_timing_paths -fall_from [get_ports $reset] -path_delay max -corner $corner \
        -group_path_count 1 -sort_by_slack]
      if {[llength $path] == 0} {
        error "report_unit: no assertion path from $reset"
      }
      set slack [get_property [lindex $path 0] slack]
      emit [format "reset %s assertion %s worst slack %.1f ps" $reset $corner $slack]
      if {$slack < 0} {
        lappend failures "$reset assertion at $corner"
      }
    }
  }
}

# Stop after the timing for a global route, which has no wiring to check
if {$stage eq "grt"} {
  if {[llength $failures] > 0} {
    emit "FAIL [join $failures {, }]"
    close $out
    exit 1
  }
  emit "PASS on timing after global route"
  close $out
  exit
}

# Count the router violations in the final report
set drc [regexp -all -line {^\s*violation type:} [slurp $::env(REPORTS_DIR)/5_route_drc.rpt]]
emit "router drc violations $drc"
if {$drc > 0} {
  lappend failures "router violations"
}

# Find signal nets with more than one pin and no wire
set open 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr open
  }
}
emit "unrouted nets $open"
if {$open > 0} {
  lappend failures "unrouted nets"
}

if {[llength $failures] > 0} {
  emit "FAIL [join $failures {, }]"
  close $out
  exit 1
}
emit "PASS"
close $out
