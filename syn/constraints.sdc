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

# Reference port delays to a register
# Delays from the ideal clock edge launch every input at time zero after clock
# tree synthesis, while the capturing register sees the whole insertion delay,
# so hold repair buffered each input by that delay. In the port the register on
# the other side of a port hangs on the same tree, so the delays start from the
# clock pin of one register of the unit, which follows the tree at each corner.
proc port_reference {clock} {
  set pins [all_registers -edge_triggered -clock $clock -clock_pins]
  if {[llength $pins] == 0} {
    return {}
  }
  return [list -reference_pin [lindex $pins 0]]
}

# Constrain every port against every clock
# A unit with two clocks does not say which domain a port belongs to, so each
# port gets its delays against both, and the clock groups below leave only the
# pair in the register's own domain timed.
set inputs [delete_from_list [all_inputs] [get_ports -quiet {clk clk_core clk_rx}]]
foreach clock $clocks {
  set reference [port_reference $clock]
  set_input_delay -add_delay -max [expr {$io_max * $period}] -clock $clock {*}$reference $inputs
  set_input_delay -add_delay -min [expr {$io_min * $period}] -clock $clock {*}$reference $inputs
  set_output_delay -add_delay -max [expr {$io_max * $period}] -clock $clock {*}$reference [all_outputs]
  set_output_delay -add_delay -min [expr {$io_min * $period}] -clock $clock {*}$reference [all_outputs]
}
set reference [port_reference [lindex $clocks 0]]

# Cut paths between the domains
# Data crosses only through synchronizers and Gray-coded pointers.
if {[llength $clocks] > 1} {
  set_clock_groups -asynchronous -group [get_clocks clk_core] -group [get_clocks clk_rx]
}

# Budget the retry ready at the credit unit
# bd_llr_tx_ready leaves a register in llr and reaches tx_ready through one gate
# in cbf, so a cbf run gives it 10 % of the period outside the unit instead of 60 %.
# The port run times the whole path.
set llr_ready [get_ports -quiet bd_llr_tx_ready]
if {[llength $llr_ready] > 0} {
  set_input_delay -max [expr {0.1 * $period}] -clock [lindex $clocks 0] {*}$reference $llr_ready
  set_input_delay -min [expr {$io_min * $period}] -clock [lindex $clocks 0] {*}$reference $llr_ready
}

# Budget the buffer setting at the credit unit
# cfg_cbf_tx_buf leaves a register in csr, and a change must act two cycles after
# the write, so a cbf run gives it 10 % of the period outside the unit.
set tx_buf [get_ports -quiet cfg_cbf_tx_buf*]
if {[llength $tx_buf] > 0} {
  set_input_delay -max [expr {0.1 * $period}] -clock [lindex $clocks 0] {*}$reference $tx_buf
  set_input_delay -min [expr {$io_min * $period}] -clock [lindex $clocks 0] {*}$reference $tx_buf
}

# Budget the syndrome flags at the corrector
# The flags leave registers in fsyn and reach the crossing's message FIFO through
# two gates in fcor, so a fcor run gives them 10 % of the period outside the unit.
set syn_flags [get_ports -quiet {bd_fsyn_syn_valid bd_fsyn_syn_nz}]
if {[llength $syn_flags] > 0} {
  set_input_delay -max [expr {0.1 * $period}] -clock [lindex $clocks 0] {*}$reference $syn_flags
  set_input_delay -min [expr {$io_min * $period}] -clock [lindex $clocks 0] {*}$reference $syn_flags
}

# Budget the first-cycle flag at the retry unit
# rst_first leaves a register of the core reset synchronizer in the glue and
# reaches the client RX bus through two gates in llr, so an llr run gives it
# 10 % of the period outside the unit.
set rst_first [get_ports -quiet rst_first]
if {[llength $rst_first] > 0} {
  set_input_delay -max [expr {0.1 * $period}] -clock [lindex $clocks 0] {*}$reference $rst_first
  set_input_delay -min [expr {$io_min * $period}] -clock [lindex $clocks 0] {*}$reference $rst_first
}

# Budget the sent report at the credit unit
# bd_llr_cr_sent and its class, count and turn leave registers in llr and pick
# the urgency and the turn of a class in cbf, so a cbf run gives them 10 % of the
# period outside the unit. The port run times the whole path.
set cr_sent [get_ports -quiet bd_llr_cr_sent*]
if {[llength $cr_sent] > 0} {
  set_input_delay -max [expr {0.1 * $period}] -clock [lindex $clocks 0] {*}$reference $cr_sent
  set_input_delay -min [expr {$io_min * $period}] -clock [lindex $clocks 0] {*}$reference $cr_sent
}
