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

# Bound paths between the domains
# The clocks are asynchronous, but the crossing is safe only while every bit of a
# Gray pointer reaches its synchronizer within one destination period of the others,
# and while a FIFO entry or hold word settles before the pointer or toggle that
# releases it has passed two flops. Every path from a register of one clock to a
# register of the other therefore gets a maximum datapath delay of one period, with
# the clock trees left out, and no hold check. The first flop of a level synchronizer
# (status bits, run and ready flags, request and acknowledge toggles) samples a lone
# bit, so only it stays cut. A port is timed against both clocks. Against the other
# clock the one-period bound is looser than the port delay of its own domain before
# clock tree synthesis. After it, an input delay also carries the tree delay of its
# reference register, which the bound does not take off, so an input path is then
# held tighter against the other clock than against its own.
if {[llength $clocks] > 1} {
  foreach {from to} {clk_core clk_rx clk_rx clk_core} {
    set_max_delay -ignore_clock_latency $period -from [get_clocks $from] -to [get_clocks $to]
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
  set level_sync [get_cells -quiet -hierarchical {*_sync.meta* *_sync/meta*}]
  if {[llength $level_sync] > 0} {
    set_false_path -setup -to $level_sync
  }
}

# Bound the reset assertion across the domains
# Each reset clears its own side of the crossing at once and the other side through
# the reset synchronizer of the other domain. A cleared pointer passes a synchronizer
# in two edges, so both assertions must arrive within one cycle of each other.
# OpenSTA follows a clear pin into the flop output only with preset and clear arcs
# enabled, so the cdc run enables them and bounds the assertion at every register
# output to one period after the reset input, plus the input delay that both paths
# share. The bound uses -probe, so the other paths through those outputs are kept.
# Paths that go on through a clear pin into a data pin or an output are cut, because
# that side is in reset by then. The port run leaves the arcs off, because every
# unit would need the same cut.
set cross_reset [get_cells -quiet {*u_rx_in_core.* *u_core_in_rx.*}]
if {[llength $cross_reset] > 0} {
  set sta_preset_clear_arcs_enabled 1
  set resets [get_ports {rst_core_n rst_rx_n}]
  set clear_pins [all_registers -async_pins]
  foreach pin $clear_pins {
    set clear([get_full_name $pin]) 1
  }
  set reset_cut [all_outputs]
  foreach pin [all_registers -data_pins] {
    if {![info exists clear([get_full_name $pin])]} {
      lappend reset_cut $pin
    }
  }
  set_false_path -through $clear_pins -to $reset_cut
  set reset_ends [all_registers -output_pins]
  set_max_delay -probe [expr {(1 + $io_max) * $period}] -fall_from $resets -to $reset_ends
}

# Budget the paths between units
# A path from a register of one unit through gates of another leaves less than
# the default 60 % outside each side. Each path below gets a share in every unit
# it crosses, and the shares add to no more than the period. A budget sets the
# maximum delay outside the unit on the named ports of one direction, so the same
# rule serves both the driving and the receiving unit. The minimum delay stays at
# 5 %. The port run times every one of these paths whole.
proc ports_of {pattern direction} {
  set found {}
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] == $direction} {
      lappend found $port
    }
  }
  return $found
}

proc port_budget {pattern direction outside {clock_name {}}} {
  global period io_min
  set ports [ports_of $pattern $direction]
  if {[llength $ports] == 0} {
    return
  }
  if {$clock_name == {}} {
    set clock [lindex [all_clocks] 0]
  } else {
    set clock [get_clocks $clock_name]
  }
  set reference [port_reference $clock]
  foreach port $ports {
    set ::budgeted([get_full_name $port]) 1
  }
  if {$direction == "input"} {
    set_input_delay -max [expr {$outside * $period}] -clock $clock {*}$reference $ports
    set_input_delay -min [expr {$io_min * $period}] -clock $clock {*}$reference $ports
  } else {
    set_output_delay -max [expr {$outside * $period}] -clock $clock {*}$reference $ports
    set_output_delay -min [expr {$io_min * $period}] -clock $clock {*}$reference $ports
  }
}

# Retry ready, llr 10 % and cbf 90 %
# bd_llr_tx_ready leaves a register in llr and reaches tx_ready through one gate in cbf.
port_budget bd_llr_tx_ready output 0.9
port_budget bd_llr_tx_ready input 0.1

# Session start, llr 10 % and cbf 90 %
# bd_llr_tx_init_done leaves session registers in llr through a few gates, and
# holds tx_ready low in cbf in the cycle of a session start.
port_budget bd_llr_tx_init_done output 0.9
port_budget bd_llr_tx_init_done input 0.1

# Buffer setting, csr 20 % and cbf 80 %
# cfg_cbf_tx_buf leaves a register in csr, and a change must act two cycles after the
# write. At 10 % the csr layout failed by 16.6 ps at WC on the flop, its output
# inverter and two buffers.
port_budget cfg_cbf_tx_buf* output 0.8
port_budget cfg_cbf_tx_buf* input 0.2

# Credit enable, csr 20 % and cbf 80 %
# cfg_credit_en leaves a register in csr and decides, in cbf, whether each start of
# a beat is dropped or charged, which feeds the balance sum of its class. The cbf
# layout at the 60 % default failed by 135.6 ps at WC on that path.
port_budget cfg_credit_en output 0.8
port_budget cfg_credit_en input 0.2

# Injection settings, csr 10 % and lane 90 %
# cfg_inj_* leave registers in csr and pick, for each of the 100 symbols of a line,
# whether it is hit in lane.
port_budget cfg_inj_* output 0.9
port_budget cfg_inj_* input 0.1

# Syndromes and their flags, fsyn 10 % and fkes or fcor 90 %
# The flags leave registers in fsyn and reach the crossing's message FIFO through two
# gates in fcor. The syndromes leave registers in fsyn and run the first two solver
# iterations in fkes in the cycle they arrive. A register in fkes would cut that path,
# but it would add a cycle to the fixed decoder latency.
port_budget bd_fsyn_syn* output 0.9
port_budget bd_fsyn_syn* input 0.1

# First-cycle flag, glue 10 % and llr 90 %
# rst_first leaves a register of the core reset synchronizer in the glue and reaches
# the client RX bus through two gates in llr.
port_budget rst_first input 0.1

# Sent report, llr 10 % and cbf 90 %
# bd_llr_cr_sent and its class, count and turn leave registers in llr and pick the
# urgency and the turn of a class in cbf.
port_budget bd_llr_cr_sent* output 0.9
port_budget bd_llr_cr_sent* input 0.1

# Credit candidate, cbf 75 % and llr 25 %
# bd_cbf_cr_* leave the INIT_ACK hold and the class pick of cbf through gates, and pass
# the message pick of llr before its offer register. The cbf layout at the 60 % default
# failed by 36.5 ps at WC on bd_cbf_cr_count.
port_budget bd_cbf_cr_* output 0.25
port_budget bd_cbf_cr_* input 0.75

# Retry messages into pcs, llr 15 %, pcs 45 % and llr 40 %
# The offered message leaves a register in llr through one mux, pcs works out its ready
# from the message kind, and llr takes the ready into its offer and event registers.
# The ready answers the message of the same cycle, so neither side can register it
# without a cycle on every message.
port_budget bd_llr_msg_data output 0.85
port_budget bd_llr_msg_nack output 0.85
port_budget msg_data input 0.15
port_budget msg_nack input 0.15
port_budget bd_pcs_msg_ready output 0.4
port_budget bd_pcs_msg_ready input 0.6

# Received messages, cdc 10 %, mrx 60 % and llr, cbf or csr 30 %
# The late bypass verdict leaves a register in cdc and clears the messages of a beat in
# mrx, which leave it without a register to keep their latency of one cycle. llr and
# csr take them into a register at once, and cbf sorts the credit counts by class first.
port_budget bd_cdc_verdict_bad output 0.9 clk_core
port_budget bd_cdc_verdict_bad input 0.1
port_budget bd_mrx_msg* output 0.3
port_budget bd_mrx_msg* input 0.7
port_budget bd_mrx_ev_msg_drop output 0.3
port_budget bd_mrx_ev_msg_drop input 0.7

# START word ACK, cdc 10 %, mrx 60 % and llr 30 %
# The ACK of the last START word of a beat leaves mrx with the messages of that beat,
# behind the same late bypass verdict, and llr takes it into a register at once.
port_budget bd_mrx_ack* output 0.3
port_budget bd_mrx_ack* input 0.7

# Constrain every other port against every clock
# A unit with two clocks does not say which domain a port belongs to, so each
# port gets its delays against both, and the clock groups above leave only the
# pair in the register's own domain timed. A budgeted port is left out here
# instead of being set again, because OpenSTA crashed on pcs when set_input_delay
# replaced the delays of a port that had them against two reference pins.
set inputs {}
foreach port [delete_from_list [all_inputs] [get_ports -quiet {clk clk_core clk_rx}]] {
  if {![info exists ::budgeted([get_full_name $port])]} {
    lappend inputs $port
  }
}
set outputs {}
foreach port [all_outputs] {
  if {![info exists ::budgeted([get_full_name $port])]} {
    lappend outputs $port
  }
}
foreach clock $clocks {
  set reference [port_reference $clock]
  set_input_delay -add_delay -max [expr {$io_max * $period}] -clock $clock {*}$reference $inputs
  set_input_delay -add_delay -min [expr {$io_min * $period}] -clock $clock {*}$reference $inputs
  set_output_delay -add_delay -max [expr {$io_max * $period}] -clock $clock {*}$reference $outputs
  set_output_delay -add_delay -min [expr {$io_min * $period}] -clock $clock {*}$reference $outputs
}
