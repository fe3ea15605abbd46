# Setup slack by clock and by unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/1_units.rpt
set out [open $report w]

# Report the worst slack of each clock
foreach clock {clk_core clk_rx} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
    -to [get_clocks $clock]]
  foreach path_end $ends {
    set line [format "clock %-8s worst %8.1f ps at %s" $clock \
      [expr {[$path_end slack] * 1e12}] [get_full_name [$path_end pin]]]
    puts $line
    puts $out $line
  }
}

# Tally failing endpoints and the worst slack by the unit that holds the endpoint.
# Only the worst endpoints are looked at, so a unit missing from the list has at
# least the slack of the last one.
set limit 20000
set ends [find_timing_paths -path_delay max -sort_by_slack -group_path_count $limit \
  -endpoint_path_count 1]
set last 0.0
foreach path_end $ends {
  set pin [get_full_name [$path_end pin]]
  set slack [$path_end slack]
  set last $slack
  if {![regexp {^(u_[a-z]+)[/.]} $pin -> unit]} {
    set unit port
  }
  if {![info exists worst($unit)]} {
    set worst($unit) $slack
    set where($unit) $pin
    set failing($unit) 0
  }
  if {$slack < 0} {
    incr failing($unit)
  }
}
puts $out [format "%d endpoints read, the last at %.1f ps" [llength $ends] [expr {$last * 1e12}]]
foreach unit [lsort [array names worst]] {
  set line [format "unit %-8s worst %8.1f ps failing %6d at %s" $unit \
    [expr {$worst($unit) * 1e12}] $failing($unit) $where($unit)]
  puts $line
  puts $out $line
}

# Show the worst path of each failing unit
foreach unit [lsort [array names worst]] {
  if {$worst($unit) < 0} {
    puts $out "\nWorst path ending in $unit"
    close $out
    report_checks -path_delay max -to [get_pins $where($unit)] -fields {fanout} >> $report
    set out [open $report a]
  }
}
close $out
puts "report_units: wrote $report"
