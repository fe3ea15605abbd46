# Core and recovered clocks at 425 MHz
set period 2353
set io_max 0.6
set io_min 0.05

foreach name {clk clk_core clk_rx} {
  if {[llength [get_ports -quiet $name]] > 0} {
    create_clock -name $name -period $period [get_ports $name]
  }
}
set clocks [all_clocks]
set_clock_uncertainty 50 $clocks

# Constrain every port against every clock
# A unit with two clocks does not say which domain a port belongs to, so each
# port gets its delays against both, and the clock groups below leave only the
# pair in the register's own domain timed.
set inputs [delete_from_list [all_inputs] [get_ports -quiet {clk clk_core clk_rx}]]
foreach clock $clocks {
  set_input_delay -add_delay -max [expr {$io_max * $period}] -clock $clock $inputs
  set_input_delay -add_delay -min [expr {$io_min * $period}] -clock $clock $inputs
  set_output_delay -add_delay -max [expr {$io_max * $period}] -clock $clock [all_outputs]
  set_output_delay -add_delay -min [expr {$io_min * $period}] -clock $clock [all_outputs]
}

# Cut paths between the domains
# Data crosses only through synchronizers and Gray-coded pointers.
if {[llength $clocks] > 1} {
  set_clock_groups -asynchronous -group [get_clocks clk_core] -group [get_clocks clk_rx]
}
