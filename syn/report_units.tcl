# Setup slack by clock and by unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/1_units.rpt
set out [open $report w]

# Read the worst endpoints of each clock path group
# Only the worst endpoints are read, so a unit missing from the list has at least
# the slack of the last one read.
set limit 20000
foreach clock {clk_core clk_rx} {
  if {[llength [get_clocks -quiet $clock]] == 0} {
    continue
  }
  set ends [find_timing_paths -path_delay max -sort_by_slack -group_path_count $limit \
    -endpoint_path_count 1 -path_group $clock]
  set count 0
  set last 0.0
  foreach path_end $ends {
    set pin [get_full_name [[$path_end vertex] pin]]
    set slack [$path_end slack]
    set last $slack
    incr count
    if {$count == 1} {
      set line [format "clock %-8s worst %8.1f ps at %s" $clock [expr {$slack * 1e12}] $pin]
      puts $line
      puts $out $line
    }

    # Tally by the unit that holds the endpoint
    if {![regexp {^(u_[a-z]+)[/.]} $pin -> unit]} {
      set unit port
    }
    set key "$clock $unit"
    if {![info exists worst($key)]} {
      set worst($key) $slack
      set where($key) $pin
      set failing($key) 0
    }
    if {$slack < 0} {
      incr failing($key)
    }
  }
  puts $out [format "clock %-8s %d endpoints read, the last at %.1f ps" $clock $count \
    [expr {$last * 1e12}]]
}

# List each unit by clock
foreach key [lsort [array names worst]] {
  set line [format "%-15s worst %8.1f ps failing %6d at %s" $key \
    [expr {$worst($key) * 1e12}] $failing($key) $where($key)]
  puts $line
  puts $out $line
}
close $out

# Show the worst path of each failing unit
foreach key [lsort [array names worst]] {
  if {$worst($key) < 0} {
    set out [open $report a]
    puts $out "\nWorst path, $key"
    close $out
    set end [get_pins -quiet $where($key)]
    if {[llength $end] == 0} {
      set end [get_ports $where($key)]
    }
    report_checks -path_delay max -to $end -fields {fanout} >> $report
  }
}
puts "report_units: wrote $report"
