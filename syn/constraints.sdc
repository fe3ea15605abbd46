# 425 MHz core and recovered clocks, ASAP7 units are picoseconds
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

# Every port gets a maximum and a minimum delay against the first clock
set ref [lindex $clocks 0]
set inputs [delete_from_list [all_inputs] [get_ports -quiet {clk clk_core clk_rx}]]
set_input_delay -max [expr {$io_max * $period}] -clock $ref $inputs
set_input_delay -min [expr {$io_min * $period}] -clock $ref $inputs
set_output_delay -max [expr {$io_max * $period}] -clock $ref [all_outputs]
set_output_delay -min [expr {$io_min * $period}] -clock $ref [all_outputs]

# The two clock domains meet only through synchronizers and Gray-coded pointers
if {[llength $clocks] > 1} {
  set_clock_groups -asynchronous -group [get_clocks -quiet clk_core] -group [get_clocks -quiet clk_rx]
}
