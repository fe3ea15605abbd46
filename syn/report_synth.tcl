# Timing of a unit or the port after synthesis

# Read both corners
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# Link the top from one netlist per unit and the port glue
set top $::env(DESIGN_NAME)
# Drop the parameter values that the glue passes to its black boxes, because the
# OpenSTA reader does not take them. Each unit netlist is built with them already.
foreach netlist $::env(SYNTH_NETLISTS) {
  puts "report_synth: reading $netlist"
  set file [open $netlist]
  set text [read $file]
  close $file
  if {[regsub -all {#\((\s*\.\w+\([^()]*\),?)*\s*\)} $text {} text] > 0} {
    set netlist [file join $::env(OBJECTS_DIR) [file tail $netlist]]
    set file [open $netlist w]
    puts -nonewline $file $text
    close $file
  }
  read_verilog $netlist
}
sta::redirect_string_begin
link_design $top
set messages [sta::redirect_string_end]
puts $messages

# Keep a unit left out on purpose as a black box, and fail on any other gap
set missing {}
if {[info exists ::env(SYNTH_MISSING_UNITS)]} {
  set missing $::env(SYNTH_MISSING_UNITS)
}
foreach line [split $messages "\n"] {
  if {[regexp {module bd_([a-z]+) not found} $line -> unit] && [lsearch -exact $missing $unit] >= 0} {
    continue
  }
  if {[regexp {does not match|not found} $line]} {
    error "report_synth: the netlists do not fit together: $line"
  }
}
read_sdc $::env(SDC_FILE)

set report $::env(REPORTS_DIR)/synth_timing.rpt
set out [open $report w]
proc emit {line} {
  global out
  puts $line
  puts $out $line
}

# Find the units
# In the port each unit is an instance u_<unit>, and a unit run is one unit.
set units {}
if {$top eq "bd_port"} {
  foreach inst [get_cells u_*] {
    if {[regexp {^u_([a-z]+)$} [get_full_name $inst] -> unit] &&
        [lsearch -exact $missing $unit] < 0} {
      lappend units $unit
    }
  }
  set units [lsort $units]
} else {
  regexp {^bd_(.+)$} $top -> unit
  set units [list $unit]
}

# Take cells and area from each synthesis report
# The glue count includes one instance per unit, which is taken off.
set total_cells 0
set total_area 0.0
foreach netlist $::env(SYNTH_NETLISTS) {
  regexp {/bd_([a-z]+)/base/1_2_yosys.v$} $netlist -> name
  set stat [string map {/results/ /reports/ 1_2_yosys.v synth_stat.txt} $netlist]
  set file [open $stat]
  set text [read $file]
  close $file
  if {![regexp -line {^\s+(\d+)\s+\S+\s+cells$} $text -> cells] ||
      ![regexp -line {Chip area for module '\\bd_[a-z]+': ([0-9.]+)$} $text -> area]} {
    error "report_synth: no cell count or area in $stat"
  }
  if {$name eq "port"} {
    set cells [expr {$cells - [llength $units]}]
  }
  set total_cells [expr {$total_cells + $cells}]
  set total_area [expr {$total_area + $area}]
  emit [format "cells %-6s %9d area %10.1f um2" $name $cells $area]
}
emit [format "cells %-6s %9d area %10.1f um2" total $total_cells $total_area]
foreach unit $missing {
  emit [format "black box %s, not timed" $unit]
}

# Sort register data and clock pins by unit
foreach kind {data clock} {
  foreach pin [all_registers -${kind}_pins] {
    if {$top ne "bd_port"} {
      lappend ${kind}_pins($unit) $pin
    } elseif {[regexp {^u_([a-z]+)/} [get_full_name $pin] -> unit]} {
      lappend ${kind}_pins($unit) $pin
    }
  }
}

# Outputs of a unit
proc unit_outputs {unit} {
  global top
  if {$top eq "bd_port"} {
    set outputs [get_pins -quiet -filter direction==output u_$unit/*]
  } else {
    set outputs [all_outputs]
  }
  if {[llength $outputs] == 0} {
    error "report_synth: unit $unit has no outputs"
  }
  return $outputs
}

# Worst setup slack by clock and corner
# Each unit gets its worst path into its registers, its worst path between its own
# registers, which no port delay reaches, and its worst path leaving it.
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
if {[llength $clocks] == 0} {
  error "report_synth: no clocks"
}
proc worst {corner clock args} {
  set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 1 \
    -path_group $clock {*}$args]
  if {[llength $paths] == 0} {
    return {}
  }
  set path [lindex $paths 0]
  set slack [expr {[$path slack] * 1e12}]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [list $slack $start $end]
}
set failing {}
foreach corner {WC BC} {
  foreach clock $clocks {
    set result [worst $corner $clock]
    if {$result eq {}} {
      error "report_synth: no $clock path at $corner"
    }
    emit [format "setup %-2s %-8s %-6s all %8.1f ps from %s to %s" \
      $corner $clock $top {*}$result]
  }

  # Worst crossing path of each direction, bounded by the constraints to one period
  # Only data pins are timed, because the reset nets are not buffered before placement.
  # The reset assertion of the crossing is reported on its own below.
  if {[lsearch -exact $clocks clk_core] >= 0 && [lsearch -exact $clocks clk_rx] >= 0} {
    foreach {from to} {clk_core clk_rx clk_rx clk_core} {
      set async {}
      foreach pin [all_registers -clock $to -async_pins] {
        dict set async [get_full_name $pin] 1
      }
      set data_ends {}
      foreach pin [all_registers -clock $to -data_pins] {
        if {![dict exists $async [get_full_name $pin]]} {
          lappend data_ends $pin
        }
      }
      set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 1 \
        -from [all_registers -clock $from] -to $data_ends]
      # A unit with both clocks but no crossing of its own (pcs, lane) has none
      if {[llength $paths] == 0} {
        if {$top eq "bd_cdc" || $top eq "bd_port"} {
          error "report_synth: no crossing path from $from to $to at $corner"
        }
        emit [format "setup %-2s %-8s %-6s crs none, no register path from %s" $corner $to $top $from]
        continue
      }
      set path [lindex $paths 0]
      emit [format "setup %-2s %-8s %-6s crs %8.1f ps from %s to %s" $corner $to $top \
        [expr {[$path slack] * 1e12}] [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }

  # Worst assertion of each reset into each side of the crossing
  if {[info exists ::reset_ends] && [llength $::reset_ends] > 0} {
    foreach reset {rst_core_n rst_rx_n} {
      foreach side {clk_core clk_rx} {
        set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 1 \
          -fall_from [get_ports $reset] -to [all_registers -clock $side -output_pins]]
        if {[llength $paths] == 0} {
          error "report_synth: no assertion path of $reset into $side at $corner"
        }
        set path [lindex $paths 0]
        emit [format "setup %-2s %-8s %-6s rst %8.1f ps from %s to %s" $corner $side $top \
          [expr {[$path slack] * 1e12}] $reset [get_full_name [get_property $path endpoint]]]
      }
    }
  }
  foreach unit $units {
    if {![info exists data_pins($unit)] || ![info exists clock_pins($unit)]} {
      error "report_synth: unit $unit has no registers"
    }
    foreach kind {in reg out} {
      set found($kind) 0
    }
    foreach clock $clocks {
      set filters [list \
        in [list -to $data_pins($unit)] \
        reg [list -from $clock_pins($unit) -to $data_pins($unit)] \
        out [list -through [unit_outputs $unit]]]
      foreach {kind filter} $filters {
        set result [worst $corner $clock {*}$filter]
        if {$result eq {}} {
          continue
        }
        emit [format "setup %-2s %-8s %-6s %-3s %8.1f ps from %s to %s" \
          $corner $clock $unit $kind {*}$result]
        set found($kind) 1

        # Keep a failing path at WC to print in full below
        if {$corner eq "WC" && [lindex $result 0] < 0} {
          lappend failing [list $unit $kind $clock $filter]
        }
      }
    }

    # Fail a unit that has no figure of a kind at this corner
    # With black boxes in the port, the outputs of a unit can all end at them.
    foreach kind {in reg out} {
      if {$found($kind)} {
        continue
      }
      if {$kind eq "out" && [llength $missing] > 0} {
        emit [format "setup %-2s %-8s %-6s %-3s none, every output ends at a black box" \
          $corner all $unit $kind]
        continue
      }
      error "report_synth: unit $unit has no $kind path at $corner"
    }
  }
}
close $out

# Print each failing path at WC, and the worst path leaving each unit
foreach path $failing {
  lassign $path unit kind clock filter
  set out [open $report a]
  puts $out "\nFailing $kind path of $unit, $clock, WC"
  close $out
  report_checks -path_delay max -corner WC -path_group $clock {*}$filter \
    -fields {fanout} >> $report
}
if {[info exists ::reset_ends] && [llength $::reset_ends] > 0} {
  foreach reset {rst_core_n rst_rx_n} {
    foreach side {clk_core clk_rx} {
      set out [open $report a]
      puts $out "\nAssertion of $reset into $side, WC"
      close $out
      report_checks -path_delay max -corner WC -fall_from [get_ports $reset] \
        -to [all_registers -clock $side -output_pins] -fields {fanout slew} >> $report
    }
  }
}
foreach unit $units {
  set out [open $report a]
  puts $out "\nWorst path leaving $unit, WC"
  close $out
  report_checks -path_delay max -corner WC -through [unit_outputs $unit] \
    -fields {fanout} >> $report
}
puts "report_synth: wrote $report"
