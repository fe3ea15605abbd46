// Core reset and credit gate tests

  import "DPI-C" function void bd_model_tx_gate(
    input int dir,
    input int drop
  );

  localparam int STAT_GATE_DROPS = 197;
  localparam int STAT_GATE_QUEUED = 198;
  localparam int STAT_DROP_LINK_DOWN = 12;
  localparam int STAT_CLIENT_SKIPPED = 219;
  localparam int STAT_CLIENT_CUT = 233;
  localparam int EV_CBF_DROP = 18;
  localparam longint MARKER_FIXED = 64'hA5F0_3C96_E14B_7D28;
  localparam int MARKER_FIXED2 = 32'h5A0F_C369;

  // A count that reached the model's view of the line this many cycles ago has reached the sender's gate
  localparam int GATE_COUNT_DELAY = 200;

  string stat_names[14] = '{"FRAMES_OK", "FCS_ERR", "LEN_ERR", "POISONED", "BIN_64", "BIN_65_127", "BIN_128_255",
                            "BIN_256_511", "BIN_512_1023", "BIN_1024_1518", "BIN_1519_MAX", "CLIENT_ERR",
                            "DROP_LINK_DOWN", "BYTES_OK"};

  // B's TX lanes around a core reset: phase 1 while the reset input is low, phase 2 from the first cycle out of
  // reset. Each lane word is searched at every bit offset for a marker that starts in it.
  int lane_phase = 0;
  bit [999:0] lane_ring[64];
  int lane_wr = 0;
  bit [124:0] lane_prev[8];
  longint lane_cycles[3];
  longint lane_zero_cycles[3];
  longint lane_repeat_at[3][64];
  int lane_markers[3][8];
  int lane_bip[8][2];
  int lane_marker_cycle[8][2];
  int lane_marker_repeated[8][2];

  always @(posedge clk_b) begin
    automatic bit [999:0] lanes = b_lane_tx;
    if (lane_phase != 0) begin
      lane_cycles[lane_phase]++;

      // Smallest distance back to equal lanes, 0 for none within 63 cycles, up to the first marker after the reset
      if (lane_phase == 1 || lane_markers[2][0] == 0) begin
        automatic int found = 0;
        if (lanes == '0) lane_zero_cycles[lane_phase]++;
        for (int d = 1; d < 64 && found == 0; d++) if (lane_ring[(lane_wr - d + 1 + 64) % 64] == lanes) found = d;
        lane_repeat_at[lane_phase][found]++;
      end
      for (int l = 0; l < 8; l++) begin
        automatic bit [249:0] window = {lanes[125*l+:125], lane_prev[l]};
        for (int o = 0; o < 125; o++) begin
          if (window[o+:64] == MARKER_FIXED && window[o+88+:32] == MARKER_FIXED2) begin
            automatic int n = lane_markers[lane_phase][l];
            lane_markers[lane_phase][l]++;
            if (lane_phase == 2 && n < 2) begin
              lane_bip[l][n] = int'(window[o+72+:8]);
              lane_marker_cycle[l][n] = int'(lane_cycles[2]);
              lane_marker_repeated[l][n] = 0;

              // Note a marker word that the lane also carried within the last 63 cycles
              for (int d = 1; d < 64; d++)
                if (lane_ring[(lane_wr - d + 1 + 64) % 64][125*l+:125] == lanes[125*l+:125]) lane_marker_repeated[l][n] = d;
            end
          end
        end
      end
    end
    lane_wr = (lane_wr + 1) % 64;
    lane_ring[lane_wr] = lanes;
    for (int l = 0; l < 8; l++) lane_prev[l] = lanes[125*l+:125];
  end

  // What B's lanes carried while the reset input was low, or after the reset before the first new marker
  function automatic void report_lanes(input int phase);
    string when = phase == 1 ? "in reset" : "after the reset, before the first marker";
    int markers = 0;
    longint cycles = 0;
    for (int l = 0; l < 8; l++) markers += lane_markers[1][l];
    if (phase == 1) $display("[%0d] B lanes %s: %0d markers found", cycle, when, markers);
    for (int d = 0; d < 64; d++) cycles += lane_repeat_at[phase][d];
    $display("[%0d] B lanes %s: %0d cycles, %0d of them all zero", cycle, when, cycles, lane_zero_cycles[phase]);
    for (int d = 0; d < 64; d++)
      if (lane_repeat_at[phase][d] > 0)
        $display("[%0d] B lanes %s: %0d cycles %s", cycle, when, lane_repeat_at[phase][d],
                 d == 0 ? "equal to none of the last 63 cycles" : $sformatf("equal to the lanes %0d cycles earlier", d));
  endfunction

  // Credit gate of A's sender, predicted from its client bus and the counts on B's line
  bit gate_on;
  longint gate_cycle;
  int gate_buffer[8];
  longint gate_charged[8];
  int gate_line[8];
  int gate_line_old[8];
  longint gate_line_changed[8];
  longint gate_refund_at[$];
  int gate_refund_class[$];
  int gate_refund_units[$];
  bit gate_open;
  bit gate_dropped;
  int gate_class;
  int gate_length;
  longint gate_starts;
  longint gate_drops;
  longint gate_class_drops[8];
  longint gate_ambiguous;

  function automatic int gate_held(input int c, input int line);
    int flight;
    if (line < 0) return -1;
    flight = int'((gate_charged[c] - longint'(line)) & 16'hFFFF);
    if (flight >= 32768) flight -= 65536;
    return gate_buffer[c] - flight;
  endfunction

  // Decide each start of a beat that the bus takes at the next edge, before the driver reports it to the model.
  // Charges count from the next beat and refunds from the third, as the interface gives them.
  task automatic gate_watch();
    forever begin
      int starts[8];
      int charge[8];
      @(negedge clk_a);
      gate_cycle++;
      while (gate_refund_at.size() > 0 && gate_refund_at[0] <= gate_cycle) begin
        gate_charged[gate_refund_class[0]] -= gate_refund_units[0];
        void'(gate_refund_at.pop_front());
        void'(gate_refund_class.pop_front());
        void'(gate_refund_units.pop_front());
      end
      for (int c = 0; c < 8; c++) begin
        int line = int'(bd_model_stat(0, STAT_CREDIT_LINE + c));
        if (line != gate_line[c]) begin
          gate_line_old[c] = gate_line[c];
          gate_line[c] = line;
          gate_line_changed[c] = gate_cycle;
        end
      end
      if (!gate_on || !a_if.rst_n || !(a_if.tx_valid && a_if.tx_ready)) continue;
      starts = '{default: 0};
      charge = '{default: 0};
      for (int s = 0; s < 8; s++) begin
        if (a_if.tx_sop[s]) begin
          int c = int'(a_if.tx_class[3*s+:3]);
          int need = MAX_UNITS * (starts[c] + 1);
          int held = gate_held(c, gate_line[c]);
          bit drop = held < need;
          starts[c]++;
          gate_starts++;

          // A count that changed lately may not have reached the gate, so the start is undecided if the two
          // counts give different outcomes
          if (gate_cycle - gate_line_changed[c] < GATE_COUNT_DELAY && (gate_held(c, gate_line_old[c]) < need) != drop)
          begin
            gate_ambiguous++;
            $display("[%0d] gate: class %0d start undecided, %0d or %0d units held", cycle, c, held,
                     gate_held(c, gate_line_old[c]));
          end
          bd_model_tx_gate(0, int'(drop));
          gate_open = 1;
          gate_dropped = drop;
          gate_class = c;
          gate_length = 0;
          if (drop) begin
            gate_drops++;
            gate_class_drops[c]++;
          end else begin
            charge[c] += MAX_UNITS;
          end
        end
        if (!gate_open) continue;
        gate_length += a_if.tx_eop[s] ? 16 - int'(a_if.tx_empty[4*s+:4]) : 16;
        if (a_if.tx_eop[s]) begin
          if (!gate_dropped) begin
            gate_refund_at.push_back(gate_cycle + 3);
            gate_refund_class.push_back(gate_class);
            gate_refund_units.push_back(MAX_UNITS - frame_units(gate_length));
          end
          gate_open = 0;
        end
      end
      for (int c = 0; c < 8; c++) gate_charged[c] += charge[c];
    end
  endtask

  // Start the prediction from the credit client's charged counts, taken while A's bus is idle
  task automatic gate_start(input int buffers[8]);
    for (int c = 0; c < 8; c++) begin
      gate_buffer[c] = buffers[c];
      gate_charged[c] = credit_ab.charged[c];
      gate_line[c] = int'(bd_model_stat(0, STAT_CREDIT_LINE + c));
      gate_line_old[c] = gate_line[c];
      gate_line_changed[c] = -GATE_COUNT_DELAY;
    end
    gate_on = 1;
    fork
      gate_watch();
    join_none
  endtask

  // Statistics of one bank against the model's counts since a snapshot, all but DROP_LINK_DOWN
  task automatic compare_bank(input bd_top_regs regs, input bit rx, input int dir, input longint base[14],
                              input string name, output longint drop_link_down);
    longint value;
    for (int i = 0; i < 14; i++) begin
      longint want = bd_model_stat(dir, (rx ? STAT_RX_BANK : STAT_TX_BANK) + i) - base[i];
      stat_read(regs, rx, i, value);
      if (i == STAT_DROP_LINK_DOWN) drop_link_down = value;
      else check(value == want, $sformatf("%s %s %0d, model %0d", name, stat_names[i], value, want));
    end
  endtask

  function automatic void bank_snapshot(input int dir, input bit rx, output longint base[14]);
    for (int i = 0; i < 14; i++) base[i] = bd_model_stat(dir, (rx ? STAT_RX_BANK : STAT_TX_BANK) + i);
  endfunction

  // A's client ignores tx_credit_ok while B's client holds every class 3 frame, so class 3 runs out of its 80
  // units and the rest of its frames are dropped at the gate. The other classes hold 4,000 units and never close.
  task automatic test_credit_gate_stats();
    bit up;
    int buffers[8];
    longint drop_event;
    longint held_frames;
    void'(equal_buffers(4000, buffers));
    buffers[3] = 80;
    start_link(1, 1, 2, buffers, up);
    if (!up) return;

    // Hand the sender's view to the prediction, which counts no charge for a dropped frame
    credit_ab.checking = 0;
    credit_ab.release_hold[3] = 1;
    driver_a.obey_credit = 0;
    gate_start(buffers);
    load(driver_a, "mixed.pcap", 2);
    load(driver_b, "mixed.pcap", 1);
    $display("[%0d] A sends %0d frames without obeying tx_credit_ok, class 3 releases held at B", cycle,
             driver_a.pending());
    for (int i = 0; i < 600 && driver_a.pending() > 0; i++) cycles_a(100);
    check(driver_a.pending() == 0, $sformatf("A's client handed over every frame (%0d left)", driver_a.pending()));
    cycles_a(600);
    held_frames = credit_ab.release_due[3].size();
    $display("[%0d] B's client holds %0d class 3 frames, releasing them", cycle, held_frames);
    credit_ab.release_hold[3] = 0;
    settle(3 * RETRY_TIMEOUT);
    gate_on = 0;
    finish_retry(1, 1, 1);

    // Drops predicted by the gate rule, as the model saw them and as the port counted them
    $display("[%0d] gate: %0d starts, %0d dropped (class 3 %0d), %0d undecided", cycle, gate_starts, gate_drops,
             gate_class_drops[3], gate_ambiguous);
    check(gate_ambiguous == 0, "every start decided by the gate rule, none near a count change");
    check(gate_drops > 0 && gate_drops == gate_class_drops[3], "frames dropped at the gate, all of class 3");
    check(held_frames > 0, "frames of class 3 admitted before the gate closed");
    check(bd_model_stat(0, STAT_GATE_QUEUED) == 0 && bd_model_stat(0, STAT_GATE_DROPS) == gate_drops,
          $sformatf("model took every gate decision (%0d dropped, %0d left)", bd_model_stat(0, STAT_GATE_DROPS),
                    bd_model_stat(0, STAT_GATE_QUEUED)));
    event_read(regs_a, EV_CBF_DROP, drop_event);
    check(drop_event == gate_drops, $sformatf("A CBF_DROP %0d, predicted drops %0d", drop_event, gate_drops));

    // The model's TX bank leaves the dropped frames out
    check(bd_model_stat(0, STAT_TX_BANK) + bd_model_stat(0, STAT_TX_BANK + 11) + bd_model_stat(0, STAT_TX_BANK + 2)
          + gate_drops == driver_a.frames_sent,
          $sformatf("model TX bank %0d frames and %0d drops make the %0d frames handed over",
                    bd_model_stat(0, STAT_TX_BANK), gate_drops, driver_a.frames_sent));
    compare_stats(0);
    compare_stats(1);
    check_credit(credit_ba);
  endtask

  // First RX beat of B after a core reset, counted in edges of B's clock from the release of the reset input
  int first_rx_edge;
  bit [1023:0] first_rx_data;
  bit [7:0] first_rx_sop;
  bit [7:0] first_rx_eop;
  bit [23:0] first_rx_status;

  task automatic watch_first_rx_b();
    first_rx_edge = -1;
    for (int e = 1; e <= 2000 && first_rx_edge < 0; e++) begin
      @(posedge clk_b);
      if (b_if.rx_valid) begin
        first_rx_edge = e;
        first_rx_data = b_if.rx_data;
        first_rx_sop = b_if.rx_sop;
        first_rx_eop = b_if.rx_eop;
        first_rx_status = b_if.rx_status;
      end
    end
  endtask

  // B's core is reset while a frame from A is open on B's client bus and B's client holds class 1 frames. The
  // client pulls cr_drained low with the reset and raises it only after its last release of an old frame, well
  // after A's new INIT has reached B.
  task automatic test_reset_open_held();
    bit up;
    int took;
    int buffers[8];
    longint rx_base[14], tx_base[14];
    longint zero[14] = '{default: 0};
    longint b_rx_drop, b_tx_drop, a_rx_drop, a_tx_drop;
    longint replays0[2], rewinds0[2];
    longint acks0, inits0, frames0, frames_released, delivered0, line0, status5_b;
    longint drained_at, ack_at, line_at_drain;
    longint old_units;
    int old_frames;
    bit answered;
    void'(equal_buffers(144, buffers));
    for (int c = 1; c < 8; c += 2) buffers[c] = 179;
    start_link(1, 1, 2, buffers, up);
    if (!up) return;
    credit_ab.release_delay[1] = 1000000;
    load(driver_a, "jumbo.pcap", 4);
    load(driver_b, "mixed.pcap", 1);
    for (int i = 0; i < 400 && !(monitor_b.in_frame && credit_ab.release_due[1].size() > 0); i++) cycles_a(5);
    check(monitor_b.in_frame && credit_ab.release_due[1].size() > 0,
          "a frame open on B's client bus and class 1 frames held by B's client");

    // Take the model's counts at the reset, since B's counters restart from zero
    bank_snapshot(0, 1, rx_base);
    bank_snapshot(1, 0, tx_base);
    for (int dir = 0; dir < 2; dir++) begin
      replays0[dir] = bd_model_stat(dir, STAT_LINE_REPLAYS);
      rewinds0[dir] = bd_model_stat(dir, STAT_REWINDS);
    end
    acks0 = bd_model_stat(0, STAT_INIT_ACKS);
    inits0 = bd_model_stat(0, STAT_TX_INITS);
    line0 = bd_model_stat(0, STAT_LINE_FRAMES);
    status5_b = bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_ERROR));
    old_frames = credit_ab.release_due[1].size();
    old_units = 0;
    foreach (credit_ab.release_units[1][i]) old_units += credit_ab.release_units[1][i];
    credit_ab.checking = 0;
    credit_ba.checking = 0;
    garble(0, 1);
    garble(1, 1);

    // Assert the reset a quarter cycle after an edge, with the drained inputs low from the same instant. B's client
    // waits until retry is on again, because a port with retry off sends its frames without a session.
    #(period_a / 4.0);
    driver_b.paused = 1;
    b_if.tx_valid = 1'b0;
    lane_phase = 1;
    $display("[%0d] B core reset asserted, cr_drained low, B's client holds %0d class 1 frames (%0d units)", cycle,
             old_frames, old_units);
    b_core_n = 1'b0;
    b_if.cr_drained = 8'h00;
    bd_model_tx_restart(1);
    bd_model_rx_reset(0);
    cycles_a(40);
    @(posedge clk_b);
    #(period_a / 4.0);
    b_core_n = 1'b1;
    $display("[%0d] B core reset released", cycle);
    report_lanes(1);
    delivered0 = bd_model_stat(0, STAT_DELIVERED);
    frames_released = monitor_b.frames;

    // Switch retry on in the first cycle out of reset, because a port with retry off delivers frames without a
    // session
    fork
      watch_first_rx_b();
      begin
        int b_buffers[8] = buffers;
        repeat (2) @(posedge clk_b);
        regs_b.apb.write(BD_REG_CTRL, BD_REG_CTRL_RESET | 32'd1 << BD_CTRL_RETRY_EN_LSB | 32'd1 << BD_CTRL_CREDIT_EN_LSB);
        frames0 = monitor_b.frames;
        $display("[%0d] retry on at B, %0d frames delivered to B since the reset", cycle, frames0 - frames_released);
        regs_b.lane_cfg(2, 2);
        retry_regs(regs_b, 1, 1, b_buffers);
      end
      begin
        repeat (2) @(posedge clk_b);
        #1;
        lane_phase = 2;
      end
    join

    // Drop the frame that B's client had open at the reset, as the port has
    if (driver_b.offset != 0) begin
      driver_b.head++;
      driver_b.offset = 0;
    end
    driver_b.in_frame = 0;
    driver_b.paused = 0;

    // The end mark comes first, alone, in the first cycle out of reset
    $display("[%0d] first RX beat of B at edge %0d after the release: sop %02h eop %02h status %06h data %s", cycle,
             first_rx_edge, first_rx_sop, first_rx_eop, first_rx_status, first_rx_data == '0 ? "zero" : "not zero");
    check(first_rx_sop == 8'h00 && first_rx_eop == 8'h01 && first_rx_status[2:0] == BD_ST_ERROR && first_rx_data == '0,
          "first RX beat of B after the reset is the end mark alone, status 5 and zero data");
    check(first_rx_edge == 3, $sformatf("end mark in the first cycle out of reset (edge 3 after the release, seen %0d)",
                                        first_rx_edge));

    // Hold the old frames until A has sent a new INIT and a while longer
    wait_link(30000, up, took);
    check(up, "link back up after B's core reset");
    for (int i = 0; i < 40 && lane_markers[2][0] == 0; i++) cycles_a(5);
    lane_phase = 0;
    report_lanes(2);
    for (int i = 0; i < 400 && bd_model_stat(0, STAT_TX_INITS) == inits0; i++) cycles_a(50);
    check(bd_model_stat(0, STAT_TX_INITS) > inits0, "A sent a new INIT to B while B's client held its old frames");
    cycles_a(1500);
    check(bd_model_stat(0, STAT_INIT_ACKS) == acks0,
          $sformatf("B sent no INIT_ACK while cr_drained was low (%0d sent)", bd_model_stat(0, STAT_INIT_ACKS) - acks0));
    check(monitor_b.frames == frames0, $sformatf("B delivered no frame while cr_drained was low (%0d delivered)",
                                                 monitor_b.frames - frames0));

    // Release the old frames; the client raises cr_drained in the cycle after its last release
    line_at_drain = bd_model_stat(0, STAT_LINE_FRAMES);
    foreach (credit_ab.release_due[1][i]) credit_ab.release_due[1][i] = credit_ab.cycle_count + 1;
    credit_ab.release_delay[1] = 8;
    for (int i = 0; i < 100 && b_if.cr_drained != 8'hFF; i++) @(posedge clk_b);
    check(b_if.cr_drained == 8'hFF, "B's client drained every class");
    drained_at = cycle;
    answered = 0;
    for (int i = 0; i < RETRY_RESEND && !answered; i++) begin
      cycles_a(1);
      answered = bd_model_stat(0, STAT_INIT_ACKS) > acks0;
    end
    ack_at = cycle;
    $display("[%0d] INIT_ACK on B's line %0d cycles after cr_drained rose", cycle, ack_at - drained_at);
    check(answered, $sformatf("B answered A's INIT within %0d cycles of cr_drained rising, without the next INIT copy",
                              RETRY_RESEND));
    cycles_a(400);
    garble(0, 0);
    garble(1, 0);
    credit_ab.checking = 1;
    credit_ba.checking = 1;

    // Traffic after the reset both ways
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(80000);
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 0);
    check(bd_model_stat(0, STAT_DELIVERED) > delivered0, "A's frames reach B's client after the reset");

    // Neither sender replays a frame from before the reset
    for (int dir = 0; dir < 2; dir++)
      check(bd_model_stat(dir, STAT_LINE_REPLAYS) == replays0[dir] && bd_model_stat(dir, STAT_REWINDS) == rewinds0[dir],
            $sformatf("%s: no replay after the reset (%0d replayed frames, %0d rewinds)", dir == 0 ? "A to B" : "B to A",
                      bd_model_stat(dir, STAT_LINE_REPLAYS) - replays0[dir], bd_model_stat(dir, STAT_REWINDS) - rewinds0[dir]));

    // B's banks count from the reset and leave out the end mark; A's count on
    compare_bank(regs_b, 1, 0, rx_base, "B RX", b_rx_drop);
    compare_bank(regs_b, 0, 1, tx_base, "B TX", b_tx_drop);
    compare_bank(regs_a, 1, 1, zero, "A RX", a_rx_drop);
    compare_bank(regs_a, 0, 0, zero, "A TX", a_tx_drop);
    status5_b = bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_ERROR)) - status5_b;
    $display("[%0d] B RX DROP_LINK_DOWN %0d: %0d frames with status 5 since the reset, %0d frames on A's line from the reset to the drain",
             cycle, b_rx_drop, status5_b, line_at_drain - line0);
    check(b_rx_drop >= status5_b && b_rx_drop <= status5_b + line_at_drain - line0,
          "B RX DROP_LINK_DOWN within the frames that could meet B's closed session");
    $display("[%0d] A RX DROP_LINK_DOWN %0d, frames with status 5 at A %0d; TX DROP_LINK_DOWN A %0d, B %0d", cycle,
             a_rx_drop, bd_model_stat(1, STAT_RX_STATUS + int'(BD_ST_ERROR)), a_tx_drop, b_tx_drop);
    check(a_rx_drop >= bd_model_stat(1, STAT_RX_STATUS + int'(BD_ST_ERROR)),
          "A RX DROP_LINK_DOWN counts at least every frame that the drop ended with status 5");

    // Old releases were ignored, so every class admits exactly its buffer
    for (int i = 0; i < 40 && credit_ab.waiting() > 0; i++) cycles_a(100);
    cycles_a(3 * refresh_cycles);
    credit_probe(credit_ab);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // B's lanes cycle by cycle across a core reset: zero from the assertion without an edge, zero in every cycle of
  // the reset and after release edges 1 to 15, a marker group at bit 0 of lanes 0 to 3 and bit 5 of lanes 4 to 7 after edge 16, and no lane word
  // from before the reset sent again in the cycles after it
  localparam int LANE_FIRST_EDGE = 16;
  localparam int LANE_OLD_CYCLES = 400;

  bit [999:0] lane_old[64];
  bit lane_zero_at_assert;
  longint lane_reset_cycles;
  longint lane_reset_nonzero;
  int lane_early_nonzero;
  int lane_first_nonzero_edge;
  bit [7:0] lane_marker_at_first;
  int lane_old_repeats;
  int lane_old_compared;

  // Lanes 4 to 7 take 12 symbols in the first cycle of the striping pattern and 13 in the second, so their
  // codeword starts half a symbol (5 bits) later in the lane word than those of lanes 0 to 3
  function automatic int lane_marker_offset(input int lane);
    return (lane < 4) ? 0 : 5;
  endfunction

  function automatic bit lane_has_marker(input bit [124:0] word, input int offset);
    return word[offset+:64] == MARKER_FIXED && word[offset+88+:32] == MARKER_FIXED2;
  endfunction

  task automatic lanes_in_reset();
    forever begin
      @(posedge clk_b);
      #1;
      if (b_core_n) break;
      lane_reset_cycles++;
      if (b_lane_tx != '0) lane_reset_nonzero++;
    end
  endtask

  task automatic lanes_after_release();
    lane_first_nonzero_edge = -1;
    for (int e = 1; e <= LANE_OLD_CYCLES; e++) begin
      @(posedge clk_b);
      #1;
      if (e < LANE_FIRST_EDGE && b_lane_tx != '0) lane_early_nonzero++;
      if (lane_first_nonzero_edge < 0 && b_lane_tx != '0) lane_first_nonzero_edge = e;
      if (e == LANE_FIRST_EDGE)
        for (int l = 0; l < 8; l++) lane_marker_at_first[l] = lane_has_marker(b_lane_tx[125*l+:125], lane_marker_offset(l));

      // Compare every lane word but zero and marker words with the same lane before the reset
      for (int l = 0; l < 8; l++) begin
        bit [124:0] word;
        word = b_lane_tx[125*l+:125];
        if (word == '0 || lane_has_marker(word, lane_marker_offset(l))) continue;
        lane_old_compared++;
        for (int d = 0; d < 64; d++)
          if (lane_old[d][125*l+:125] == word) begin
            lane_old_repeats++;
            if (lane_old_repeats <= 4)
              $display("[%0d] B lane %0d after release edge %0d repeats a lane word from before the reset", cycle, l, e);
            break;
          end
      end
    end
  endtask

  // A long core reset of B in traffic. The TX stream stops, so the partner loses lock, and it restarts afterwards, so
  // the partner relocks. The first two markers after a TX reset carry a BIP of zero.
  task automatic test_reset_core_lanes();
    bit up;
    int took;
    bit [7:0] lock, prbs_lock;
    bit align, skew_err, local_fault, remote_fault, deg, cdc;
    int skew;
    bit lost = 0;
    longint lost_at = -1;
    longint asserted;
    bit all_seen;
    start_short(up);
    if (!up) return;
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    cycles_a(800);
    garble(0, 1);
    garble(1, 1);
    #(period_a / 4.0);
    lane_old = lane_ring;
    b_core_n = 1'b0;
    #1;
    lane_zero_at_assert = b_lane_tx == '0;
    fork
      lanes_in_reset();
    join_none
    bd_model_tx_restart(1);
    lane_phase = 1;
    asserted = cycle;
    $display("[%0d] B core reset asserted for about 750 cycles, lanes %s 1 ps later", cycle,
             lane_zero_at_assert ? "all zero" : "NOT zero");

    // Poll A's lock while B stays in reset, about 34 marker periods at N = 4
    for (int i = 0; i < 24; i++) begin
      cycles_a(25);
      regs_a.lane_status(lock, align, skew_err, skew, prbs_lock);
      regs_a.link_status(local_fault, remote_fault, deg, cdc);
      if ((!align || local_fault) && !lost) begin
        lost = 1;
        lost_at = cycle - asserted;
      end
    end
    check(lost, $sformatf("A lost alignment while B's core was in reset (first seen %0d cycles after the assertion)",
                          lost_at));
    @(posedge clk_b);
    #(period_a / 4.0);
    b_core_n = 1'b1;
    $display("[%0d] B core reset released", cycle);
    fork
      lanes_after_release();
    join_none
    repeat (2) @(posedge clk_b);
    #1;
    lane_phase = 2;
    regs_b.lane_cfg(2, 2);

    report_lanes(1);
    check(lane_zero_at_assert, "B lanes all zero as soon as the core reset is asserted");
    check(lane_reset_cycles > 0 && lane_reset_nonzero == 0,
          $sformatf("B lanes all zero in every cycle of the core reset (%0d of %0d cycles not)", lane_reset_nonzero,
                    lane_reset_cycles));

    // The TX restarts and A relocks
    wait_link(30000, up, took);
    check(up, "TX restarted after B's core reset and A relocked");
    all_seen = 0;
    for (int i = 0; i < 200 && !all_seen; i++) begin
      cycles_a(50);
      all_seen = 1;
      for (int l = 0; l < 8; l++) if (lane_markers[2][l] < 2) all_seen = 0;
    end
    lane_phase = 0;
    report_lanes(2);
    $display("[%0d] B lanes after the release: first nonzero after edge %0d, marker group at bit 0 or 5 after edge %0d on lanes %08b, %0d lane words compared with the 64 cycles before the reset, %0d repeated",
             cycle, lane_first_nonzero_edge, LANE_FIRST_EDGE, lane_marker_at_first, lane_old_compared, lane_old_repeats);
    check(lane_early_nonzero == 0, $sformatf("B lanes all zero after release edges 1 to %0d (%0d edges not)",
                                             LANE_FIRST_EDGE - 1, lane_early_nonzero));
    check(lane_marker_at_first == 8'hFF, $sformatf("B lanes carry a marker group at bit 0 of lanes 0 to 3 and bit 5 of lanes 4 to 7 after release edge %0d",
                                                   LANE_FIRST_EDGE));
    check(lane_old_compared > 0 && lane_old_repeats == 0,
          $sformatf("no B lane word from before the reset sent again in %0d cycles (%0d repeated)", LANE_OLD_CYCLES,
                    lane_old_repeats));
    check(all_seen, "two markers on every B lane after the reset");
    for (int l = 0; l < 8; l++)
      for (int n = 0; n < 2 && n < lane_markers[2][l]; n++) begin
        $display("[%0d] B lane %0d marker %0d after the reset in cycle %0d, BIP %02h%s", cycle, l, n,
                 lane_marker_cycle[l][n], lane_bip[l][n], lane_marker_repeated[l][n] > 0 ?
                 $sformatf(", same lane word as %0d cycles earlier", lane_marker_repeated[l][n]) : "");
        check(lane_bip[l][n] == 0, $sformatf("B lane %0d marker %0d after the reset carries BIP zero (%02h)", l, n,
                                             lane_bip[l][n]));
      end
    cycles_a(400);
    garble(0, 0);
    garble(1, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(80000);
    finish_both(1, 1);
  endtask

  // Reset phases in traffic
  import "DPI-C" function void bd_model_reset_watch(
    input int dir,
    input int mode
  );
  import "DPI-C" function longint bd_model_reset_count(
    input int dir,
    input int which
  );
  import "DPI-C" function void bd_model_reset_cut(
    input int dir,
    input longint now
  );
  import "DPI-C" function void bd_model_reset_cut_edge(
    input int dir,
    input longint edge_fs
  );
  import "DPI-C" function void bd_model_reset_core(input int dir);

  localparam int RW_FRAMES = 0;
  localparam int RW_OK = 1;
  localparam int RW_OK_UNSENT = 2;
  localparam int RW_ERROR = 3;
  localparam int RW_ERROR_UNSENT = 4;
  localparam int RW_RETRY = 5;
  localparam int RW_WANTED = 6;
  localparam int RW_LOOSE = 7;
  localparam int RW_BAD_STATUS = 8;
  localparam int RW_CUT_FRAMES = 9;
  localparam int RW_CUT_STATUS = 10;
  localparam int RW_CUT_LATE = 11;
  localparam int RW_CUT_LATE_BAD = 12;
  localparam int RW_EARLY_STATUS = 13;
  localparam int RW_CORE_FRAMES = 14;
  localparam int RW_CORE_BAD = 15;
  localparam int RW_LOOSE_OTHER = 16;
  localparam int RW_STATUS = 32;
  localparam int WATCH_STRICT = 1;
  localparam int WATCH_LOOSE = 2;

  localparam int RESET_PHASES = 20;
  localparam int PHASE_KINDS = 4;
  localparam int CUT_END_LIMIT = 400;

  string phase_kind_names[PHASE_KINDS] = '{"in a frame", "between frames", "in a marker beat", "in an idle beat"};

  // B's client RX bus, sampled like the monitor samples it. A frame open at a core reset is ended by the end mark
  // that follows it. Any other end outside a frame is the tail of a frame whose start was not delivered.
  bit bus_b_open;
  bit bus_b_idle;
  bit bus_b_mid;
  bit bus_b_ended;
  bit bus_b_mark_due;
  longint bus_b_opened;
  int bus_b_end_status[$];
  int bus_b_tails;

  always @(posedge clk_b) begin
    automatic bit mark = 0;
    bus_b_mid = 0;
    bus_b_ended = 0;
    if (!b_core_n) bus_b_mark_due = 1;
    if (b_if.rx_valid && bus_b_mark_due) begin
      mark = b_if.rx_sop == 8'h00 && b_if.rx_eop == 8'h01 && b_if.rx_status[2:0] == BD_ST_ERROR;
      bus_b_mark_due = 0;
    end
    if (b_if.rx_valid) begin
      for (int s = 0; s < 8; s++) begin
        if (b_if.rx_sop[s]) begin
          bus_b_open = 1;
          bus_b_opened++;
        end
        if (b_if.rx_eop[s]) begin
          if (bus_b_open) bus_b_end_status.push_back(int'(b_if.rx_status[3*s+:3]));
          else if (!mark) begin
            bus_b_tails++;
            if (bus_b_tails <= 4)
              $display("[%0d] B's bus ends a frame in segment %0d with status %0d, but no frame is open", cycle, s,
                       b_if.rx_status[3*s+:3]);
          end
          bus_b_open = 0;
          bus_b_ended = 1;
        end
      end
      bus_b_mid = bus_b_open && !bus_b_ended;
    end
    bus_b_idle = !b_if.rx_valid && !bus_b_open;
  end

  // Findings of the phase tests
  int phase_hits[PHASE_KINDS];
  int phase_open_at_reset;
  int phase_cut_ended;
  int phase_cut_error;
  int phase_cut_open;
  int phase_end_marks;
  int phase_first_access;
  int phase_link_back;
  int phase_sessions_back;
  int phase_left_open;

  // Edges of B's core clock, or of its RX clock, which is A's clock
  task automatic domain_edges(input bit core, input int n);
    if (core) repeat (n) @(posedge clk_b);
    else repeat (n) @(posedge clk_a);
  endtask

  // Eighths of a cycle after an edge. A's period stands for both clocks, because B's period is set at run time and a
  // delay made from it is scheduled as a possible zero delay.
  task automatic after_edge(input int eighths);
    repeat (eighths) #(period_a / 8.0);
  endtask

  // Wait for the kind of moment on B's side that a phase resets in, or give up after the limit
  task automatic phase_trigger(input int kind, input int limit, output bit found);
    longint markers = bd_model_stat(0, STAT_MARKERS);
    found = 0;
    for (int i = 0; i < limit && !found; i++) begin
      @(posedge clk_b);
      #1;
      case (kind)
        0: found = bus_b_mid;
        1: found = bus_b_ended && !bus_b_open;
        2: found = bd_model_stat(0, STAT_MARKERS) != markers;
        default: found = bus_b_idle && i > 0;
      endcase
    end
  endtask

  // Status of frame end number first on B's bus, waiting up to the limit for it, or -1. The end can come before the
  // wait starts, for example while a reset is still held.
  task automatic next_end_b(input int first, input int limit, output int status, output int waited);
    for (waited = 0; waited < limit && bus_b_end_status.size() <= first; waited++) begin
      @(posedge clk_b);
      #1;
    end
    status = bus_b_end_status.size() > first ? bus_b_end_status[first] : -1;
  endtask

  // Wait until each sender has had a new INIT_ACK since the counts given
  task automatic wait_new_sessions(input longint acks_ab, input longint acks_ba, input int timeout, output bit up);
    longint start = cycle;
    up = 0;
    while (!up && cycle - start < timeout) begin
      cycles_a(50);
      up = bd_model_stat(0, STAT_INIT_ACKS) > acks_ab && bd_model_stat(1, STAT_INIT_ACKS) > acks_ba;
    end
  endtask

  // One reset of B's RX or core domain at phase p. Four kinds of moment take turns, and each kind comes back with a
  // later offset from its trigger, a different hold and a different fraction of the cycle for the asserting edge.
  task automatic reset_phase(input bit core, input bit retry, input int p, input int buffers[8]);
    int kind = p % PHASE_KINDS;
    int step = p / PHASE_KINDS;
    int offsets[PHASE_KINDS] = '{3 * step, step, 6 * step, step / 2};
    int hold = 2 + (7 * p) % 23;
    int eighths = 1 + (3 * p) % 7;
    string name = core ? "B core reset" : "B RX reset";
    bit found, up, open_at_reset, idle_at_reset;
    int ends_at_reset;
    int status, waited, took;
    longint acks_ab = bd_model_stat(0, STAT_INIT_ACKS);
    longint acks_ba = bd_model_stat(1, STAT_INIT_ACKS);
    logic [31:0] id;

    // Keep A busy toward B
    if (driver_a.pending() < 40) load(driver_a, "mixed.pcap", 1);
    if (!retry && driver_b.pending() < 10) load(driver_b, "mixed.pcap", 1);

    phase_trigger(kind, 4000, found);
    check(found, $sformatf("phase %0d: B's side reached a moment %s", p, phase_kind_names[kind]));
    if (!found) return;
    phase_hits[kind]++;
    domain_edges(core, offsets[kind] + int'(!core));
    after_edge(eighths);
    open_at_reset = bus_b_open;
    idle_at_reset = bus_b_idle;
    ends_at_reset = bus_b_end_status.size();
    garble(0, 1);
    garble(1, 1);

    // Hold B's client while retry is off after its core reset, because a port with retry off sends its frames
    // without a session
    if (core && retry) begin
      driver_b.paused = 1;
      b_if.tx_valid = 1'b0;
    end
    if (core) begin
      b_core_n = 1'b0;
      bd_model_tx_restart(1);
      if (retry) bd_model_rx_reset(0);
    end else begin
      b_rx_n = 1'b0;
      bd_model_reset_cut(0, now_fs());
    end
    $display("[%0d] phase %0d: %s asserted %s, %0d cycles after the trigger and %0d/8 of a cycle after the edge, held %0d cycles (bus %s)",
             cycle, p, name, phase_kind_names[kind], offsets[kind], eighths, hold,
             open_at_reset ? "in a frame" : idle_at_reset ? "idle" : "between frames");
    // Take the frame open on B's bus at the second core edge after an RX reset asserts. A last segment driven at
    // core edge 1 or earlier carries the frame's own status, because the port sees the reset only at edge 1.
    fork
      domain_edges(core, hold);
      if (!core) begin
        @(posedge clk_b);
        bd_model_reset_cut_edge(0, now_fs());
        @(posedge clk_b);
        #1;
        open_at_reset = bus_b_open;
        ends_at_reset = bus_b_end_status.size();
      end
    join
    after_edge(2);
    if (core) begin
      b_core_n = 1'b1;
      bd_model_reset_core(0);
    end else begin
      b_rx_n = 1'b1;
    end

    // Access in the first cycle after the reset ends. The core reset also gives the end mark in that cycle, and the
    // RX reset ends the frame open on B's bus with status 5.
    if (core) begin
      fork
        watch_first_rx_b();
        begin
          repeat (2) @(posedge clk_b);
          if (retry) begin
            regs_b.apb.write(BD_REG_CTRL, BD_REG_CTRL_RESET | 32'd1 << BD_CTRL_RETRY_EN_LSB);
            regs_b.apb.read(BD_REG_CTRL, id);
            check(id[BD_CTRL_RETRY_EN_LSB] == 1'b1, $sformatf("phase %0d: CTRL written in the first cycle after %s reads back %08h",
                                                             p, name, id));
          end else begin
            regs_b.apb.read(BD_REG_ID, id);
            check(id == BD_REG_ID_RESET, $sformatf("phase %0d: ID read in the first cycle after %s returns %08h", p, name,
                                                   id));
          end
          phase_first_access++;
          regs_b.lane_cfg(2, 2);
          if (retry) retry_regs(regs_b, 1, 0, buffers);
        end
      join
      check(first_rx_edge == 3 && first_rx_sop == 8'h00 && first_rx_eop == 8'h01 && first_rx_status[2:0] == BD_ST_ERROR,
            $sformatf("phase %0d: end mark alone with status 5 in the first cycle after %s (edge %0d, sop %02h eop %02h status %0d)",
                      p, name, first_rx_edge, first_rx_sop, first_rx_eop, first_rx_status[2:0]));
      phase_end_marks += first_rx_edge == 3 && first_rx_eop == 8'h01 && first_rx_status[2:0] == BD_ST_ERROR;
    end else begin
      fork
        begin
          repeat (2) @(posedge clk_a);
          @(posedge clk_b);
          regs_b.apb.read(BD_REG_ID, id);
          check(id == BD_REG_ID_RESET, $sformatf("phase %0d: ID read as %s ends returns %08h", p, name, id));
          phase_first_access++;
        end
        if (open_at_reset) begin
          next_end_b(ends_at_reset, CUT_END_LIMIT, status, waited);
          phase_open_at_reset++;
          if (status < 0) phase_cut_open++;
          else phase_cut_ended++;
          phase_cut_error += status == int'(BD_ST_ERROR);
          check(status == int'(BD_ST_ERROR), $sformatf("phase %0d: frame open on B's bus at %s ends with status 5 (status %0d, %0d cycles after the release)",
                                                       p, name, status, waited));
        end
      join
    end

    // The link comes back, with new sessions when retry is on
    wait_link(30000, up, took);
    check(up, $sformatf("phase %0d: link back up after %s", p, name));
    phase_link_back += up;
    if (retry && up) begin
      wait_new_sessions(acks_ab, acks_ba, 20000, up);
      check(up, $sformatf("phase %0d: new sessions both ways after %s (INIT_ACK %0d to A, %0d to B)", p, name,
                          bd_model_stat(0, STAT_INIT_ACKS) - acks_ab, bd_model_stat(1, STAT_INIT_ACKS) - acks_ba));
      phase_sessions_back += up;
    end
    if (core && retry) begin
      if (driver_b.offset != 0) begin
        driver_b.head++;
        driver_b.offset = 0;
      end
      driver_b.in_frame = 0;
      driver_b.paused = 0;
    end
    cycles_a(int'(4.0 * 5.44) + 400);
    garble(0, 0);
    garble(1, 0);
    $display("[%0d] phase %0d: link back after %0d cycles, B delivered %0d frames so far", cycle, p, took,
             monitor_b.frames);
  endtask

  // RX reset rounds at random points of back-to-back frames of 64 to 3,064 bytes, so that frames which crossed
  // whole before the reset still start on B's bus at core edge 2 or later. A round with retry on also waits for new
  // sessions, about 2,100 cycles, so that test runs fewer rounds.
  localparam int SHORT_ROUNDS = 100;
  localparam int SHORT_ROUNDS_RETRY = 12;
  localparam int SHORT_QUEUE = 48;

  longint short_cut_frames;
  longint short_cut_late;

  task automatic short_frames_top_up();
    while (driver_a.pending() < SHORT_QUEUE) begin
      bd_top_frame f = random_frame($urandom_range(3060, 60), $urandom_range(7, 0), 0);
      driver_a.add(f);
    end
  endtask

  task automatic rx_reset_round(input bit retry, input int r);
    int wait_edges = $urandom_range(400, 20);
    int eighths = $urandom_range(7, 1);
    int hold = $urandom_range(24, 2);
    longint cut0 = bd_model_reset_count(0, RW_CUT_FRAMES);
    longint late0 = bd_model_reset_count(0, RW_CUT_LATE);
    longint bad0 = bd_model_reset_count(0, RW_CUT_STATUS);
    longint acks_ab = bd_model_stat(0, STAT_INIT_ACKS);
    longint acks_ba = bd_model_stat(1, STAT_INIT_ACKS);
    bit up;
    int took;

    // Assert at a random edge and fraction of a cycle in the traffic
    short_frames_top_up();
    repeat (wait_edges) @(posedge clk_b);
    after_edge(eighths);
    garble(0, 1);
    garble(1, 1);
    b_rx_n = 1'b0;
    bd_model_reset_cut(0, now_fs());
    fork
      domain_edges(0, hold);
      begin
        @(posedge clk_b);
        bd_model_reset_cut_edge(0, now_fs());
      end
    join
    after_edge(2);
    b_rx_n = 1'b1;

    wait_link(30000, up, took);
    check(up, $sformatf("round %0d: link back up after B RX reset", r));
    if (retry && up) begin
      wait_new_sessions(acks_ab, acks_ba, 20000, up);
      check(up, $sformatf("round %0d: new sessions both ways after B RX reset", r));
    end
    cycles_a(int'(4.0 * 5.44) + 100);
    garble(0, 0);
    garble(1, 0);
    short_cut_frames += bd_model_reset_count(0, RW_CUT_FRAMES) - cut0;
    short_cut_late += bd_model_reset_count(0, RW_CUT_LATE) - late0;
    $display("[%0d] round %0d: B RX reset %0d edges into the traffic, %0d/8 of a cycle after the edge, held %0d cycles; %0d frames from before it ended at core edge 2 or later, %0d of them started there, %0d not with status 5",
             cycle, r, wait_edges, eighths, hold, bd_model_reset_count(0, RW_CUT_FRAMES) - cut0,
             bd_model_reset_count(0, RW_CUT_LATE) - late0, bd_model_reset_count(0, RW_CUT_STATUS) - bad0);
  endtask

  task automatic rx_reset_rounds(input bit retry);
    int rounds = retry ? SHORT_ROUNDS_RETRY : SHORT_ROUNDS;
    longint bad0 = bd_model_reset_count(0, RW_CUT_STATUS);
    longint late_bad0 = bd_model_reset_count(0, RW_CUT_LATE_BAD);
    driver_a.idle_percent = 0;
    $display("[%0d] B RX reset at %0d random points of back-to-back frames of 64 to 3,064 bytes from A", cycle,
             rounds);
    for (int r = 0; r < rounds; r++) rx_reset_round(retry, r);
    $display("[%0d] random rounds: %0d frames from before a reset ended at core edge 2 or later, %0d of them started there, %0d of those not with status 5",
             cycle, short_cut_frames, short_cut_late, bd_model_reset_count(0, RW_CUT_LATE_BAD) - late_bad0);

    // With retry on, the retry receiver drops a start that reaches it after the link falls
    if (retry)
      check(short_cut_frames > 0, "random rounds: frames from before a reset ended on B's bus at core edge 2 or later");
    else
      check(short_cut_late > 0, "random rounds: frames from before a reset started on B's bus at core edge 2 or later");
    check(bd_model_reset_count(0, RW_CUT_STATUS) == bad0,
          $sformatf("random rounds: every frame from before a reset that ended at core edge 2 or later ended with status 5 (%0d did not, %0d of them started at edge 2 or later)",
                    bd_model_reset_count(0, RW_CUT_STATUS) - bad0, bd_model_reset_count(0, RW_CUT_LATE_BAD) - late_bad0));
  endtask

  // Frames of one direction by how they ended while the watch ran
  task automatic report_watch(input int dir, input bit loose);
    string name = dir == 0 ? "A to B" : "B to A";
    $display("[%0d] %s: %0d frames delivered, %0d OK, %0d status 5 (%0d of them no prefix of a line frame), %0d RETRY, %0d with the line frame's own bad status, %0d other bad ends allowed loosely",
             cycle, name, bd_model_reset_count(dir, RW_FRAMES), bd_model_reset_count(dir, RW_OK),
             bd_model_reset_count(dir, RW_ERROR), bd_model_reset_count(dir, RW_ERROR_UNSENT),
             bd_model_reset_count(dir, RW_RETRY), bd_model_reset_count(dir, RW_WANTED),
             bd_model_reset_count(dir, RW_LOOSE));
    $display("[%0d] %s: ends by status 0 to 5: %0d %0d %0d %0d %0d %0d", cycle, name,
             bd_model_reset_count(dir, RW_STATUS), bd_model_reset_count(dir, RW_STATUS + 1),
             bd_model_reset_count(dir, RW_STATUS + 2), bd_model_reset_count(dir, RW_STATUS + 3),
             bd_model_reset_count(dir, RW_STATUS + 4), bd_model_reset_count(dir, RW_STATUS + 5));
    check(bd_model_reset_count(dir, RW_OK_UNSENT) == 0,
          $sformatf("%s: every OK frame repeats a whole line frame (%0d do not)", name,
                    bd_model_reset_count(dir, RW_OK_UNSENT)));
    if (!loose)
      check(bd_model_reset_count(dir, RW_BAD_STATUS) == 0,
            $sformatf("%s: every frame whole with the model's status or ended with status 5 (%0d other ends)", name,
                      bd_model_reset_count(dir, RW_BAD_STATUS)));
  endtask

  // B's RX or core domain reset at RESET_PHASES moments in traffic from A, with retry off or on
  task automatic test_reset_phases(input bit core, input bit retry);
    bit up;
    int buffers[8];
    string name = core ? "B core reset" : "B RX reset";
    longint skipped0;
    longint phase_cut_bad, phase_early_bad;
    watchdog_limit = core ? 400000 : 400000 + SHORT_ROUNDS * 4000;
    void'(equal_buffers(128, buffers));
    if (retry) start_link(1, 0, 2, buffers, up);
    else start_short(up);
    if (!up) return;

    // A's receiver is strict too, unless B's core reset stops B's stream mid-codeword
    bd_model_reset_watch(0, WATCH_STRICT);
    bd_model_reset_watch(1, core ? WATCH_LOOSE : WATCH_STRICT);
    load(driver_a, "mixed.pcap", 2);
    if (!retry) load(driver_b, "mixed.pcap", 1);
    cycles_a(600);
    $display("[%0d] %s at %0d phases, retry %s", cycle, name, RESET_PHASES, retry ? "on" : "off");
    for (int p = 0; p < RESET_PHASES; p++) reset_phase(core, retry, p, buffers);
    phase_cut_bad = bd_model_reset_count(0, RW_CUT_STATUS);
    phase_early_bad = bd_model_reset_count(0, RW_EARLY_STATUS);
    if (!core) rx_reset_rounds(retry);

    // Traffic after the last reset
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(80000);
    if (retry) settle(3 * RETRY_TIMEOUT);
    cycles_a(400);
    phase_left_open = int'(bus_b_open) + int'(monitor_a.in_frame);
    bd_model_reset_watch(0, 0);
    bd_model_reset_watch(1, 0);

    // Summary
    $display("[%0d] %s: %0d resets, %0d %s, %0d %s, %0d %s, %0d %s", cycle, name, RESET_PHASES, phase_hits[0],
             phase_kind_names[0], phase_hits[1], phase_kind_names[1], phase_hits[2], phase_kind_names[2],
             phase_hits[3], phase_kind_names[3]);
    $display("[%0d] %s: first-cycle accesses %0d, links back %0d, sessions back %0d, end marks %0d, frames open at an RX reset %0d (ended %0d, with status 5 %0d, still open %0d)",
             cycle, name, phase_first_access, phase_link_back, phase_sessions_back, phase_end_marks,
             phase_open_at_reset, phase_cut_ended, phase_cut_error, phase_cut_open);
    for (int k = 0; k < PHASE_KINDS; k++)
      check(phase_hits[k] >= RESET_PHASES / PHASE_KINDS, $sformatf("%s: %0d resets %s", name, phase_hits[k],
                                                                   phase_kind_names[k]));
    check(phase_first_access == RESET_PHASES, $sformatf("%s: an access in the first cycle after every reset", name));
    if (core) check(phase_end_marks == RESET_PHASES, $sformatf("%s: end mark after every reset (%0d)", name,
                                                               phase_end_marks));
    else check(phase_open_at_reset > 0 && phase_cut_error == phase_open_at_reset,
               $sformatf("%s: every frame open on B's bus at a reset ended with status 5 (%0d of %0d)", name,
                         phase_cut_error, phase_open_at_reset));
    check(phase_left_open == 0, "no frame left open on either client bus");

    // Statuses of the frames cut by or delivered across each reset, as the interface description gives them
    $display("[%0d] %s: %0d frame ends outside a frame on B's bus", cycle, name, bus_b_tails);
    check(bus_b_tails == 0, $sformatf("%s: no tail of a frame whose start was not delivered on B's bus (%0d)", name,
                                      bus_b_tails));
    if (core) begin
      $display("[%0d] %s: %0d frames delivered to B after a core reset, %0d of them neither whole with the line frame's status nor a prefix ended with status 5",
               cycle, name, bd_model_reset_count(0, RW_CORE_FRAMES), bd_model_reset_count(0, RW_CORE_BAD));
      check(bd_model_reset_count(0, RW_CORE_FRAMES) > 0 && bd_model_reset_count(0, RW_CORE_BAD) == 0,
            $sformatf("%s: every frame B delivered after a core reset started after the restart, whole with its own status or ended with status 5 (%0d did not)",
                      name, bd_model_reset_count(0, RW_CORE_BAD)));

      // B's stream stops mid-codeword, so a frame of B's that A receives across it ends poisoned, or with status 5
      // once A's link is down
      check(bd_model_reset_count(1, RW_LOOSE_OTHER) == 0,
            $sformatf("%s: every frame of B's cut by the reset ended at A poisoned or with status 5 (%0d other ends)",
                      name, bd_model_reset_count(1, RW_LOOSE_OTHER)));
    end else begin
      $display("[%0d] %s: %0d frames from before a reset ended on B's bus at core edge 2 or later (%0d started there), %0d not with status 5; %0d ends before edge 2 not with the line frame's own status",
               cycle, name, bd_model_reset_count(0, RW_CUT_FRAMES), bd_model_reset_count(0, RW_CUT_LATE),
               bd_model_reset_count(0, RW_CUT_STATUS), bd_model_reset_count(0, RW_EARLY_STATUS));
      check(bd_model_reset_count(0, RW_CUT_FRAMES) > 0 && phase_cut_bad == 0,
            $sformatf("%s phases: every frame from before a reset whose last segment was driven at core edge 2 or later ended with status 5 (%0d did not)",
                      name, phase_cut_bad));
      check(phase_early_bad == 0, $sformatf("%s phases: every frame from before a reset that ended by core edge 1 kept its line frame's own status (%0d did not)",
                                            name, phase_early_bad));
      check(bd_model_reset_count(0, RW_EARLY_STATUS) == phase_early_bad,
            $sformatf("%s random rounds: every frame from before a reset that ended by core edge 1 kept its line frame's own status (%0d did not)",
                      name, bd_model_reset_count(0, RW_EARLY_STATUS) - phase_early_bad));
    end
    report_watch(0, 0);
    report_watch(1, core);
    if (retry) begin
      finish_retry(1, 1, 0);
      for (int dir = 0; dir < 2; dir++) begin
        string data = dir == 0 ? "A to B" : "B to A";
        $display("[%0d] %s: %0d client frames delivered, %0d skipped at the drops", cycle, data,
                 bd_model_stat(dir, STAT_DELIVERED), bd_model_stat(dir, STAT_SKIPPED_AT_DROP));
        check(bd_model_stat(dir, STAT_CLIENT_MISSING) == 0,
              $sformatf("%s: every client frame after the last drop delivered (%0d missing)", data,
                        bd_model_stat(dir, STAT_CLIENT_MISSING)));
      end
    end else begin
      finish_both(1, 1);
    end
  endtask

  // Link drops with retry off. The B to A line goes dark while B receives a jumbo frame from A, so A loses lock and
  // its fault words cut the frame that it is sending. B's link goes down with that frame open on its client bus.
  localparam int LINK_DROPS = 4;

  task automatic test_link_down_cut();
    bit up;
    int took;
    bit found;
    bit lf, rf, deg, cdc;
    int status, waited;
    longint drop0, drop1;
    longint tx_drop_a;
    longint tx_drop_b;
    longint cut0, delivered0, error0, status5_0;
    int open_at_drop = 0;
    int ended_error = 0;
    int ended_other = 0;
    int left_open_b = 0;
    int left_open_a = 0;
    watchdog_limit = 300000;
    start_short(up);
    if (!up) return;
    stat_read(regs_b, 1, STAT_DROP_LINK_DOWN, drop0);
    cut0 = bd_model_stat(0, STAT_FAULT_CUT);
    delivered0 = bd_model_stat(0, STAT_FAULT_CUT_DELIVERED);
    error0 = bd_model_stat(0, STAT_FAULT_CUT_ERROR);
    status5_0 = bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_ERROR));

    // B's stream stops mid-codeword on a dark line, so A's receiver is watched loosely
    bd_model_reset_watch(0, WATCH_STRICT);
    bd_model_reset_watch(1, WATCH_LOOSE);
    load(driver_a, "jumbo.pcap", 8);
    load(driver_b, "mixed.pcap", 1);
    cycles_a(300);
    for (int d = 0; d < LINK_DROPS; d++) begin
      longint cut_before = bd_model_stat(0, STAT_FAULT_CUT);
      longint error_before = bd_model_stat(0, STAT_FAULT_CUT_ERROR);
      bit open_b;
      if (driver_a.pending() < 4) load(driver_a, "jumbo.pcap", 4);
      phase_trigger(0, 4000, found);
      check(found, $sformatf("drop %0d: a frame open on B's client bus", d));
      if (!found) return;
      cycles_a(17 * d);

      // Dark line for 300 codewords, about 1,600 cycles
      $display("[%0d] drop %0d: B to A line dark, B's bus %s, B's client has handed over %0d frames", cycle, d,
               bus_b_open ? "in a frame" : "between frames", driver_b.frames_sent);
      garble(0, 1);
      garble(1, 1);
      bd_model_stuck(1, 300);

      // B sees remote fault; the frame open on its bus then must end with status 5
      rf = 0;
      for (int i = 0; i < 400 && !rf; i++) regs_b.link_status(lf, rf, deg, cdc);
      check(rf, $sformatf("drop %0d: B receives remote fault", d));
      $display("[%0d] drop %0d: B receives remote fault, B's client has handed over %0d frames", cycle, d,
               driver_b.frames_sent);
      open_b = bus_b_open;
      if (open_b) begin
        open_at_drop++;
        next_end_b(bus_b_end_status.size(), CUT_END_LIMIT, status, waited);
        if (status == int'(BD_ST_ERROR)) ended_error++;
        else if (status >= 0) ended_other++;
        check(status == int'(BD_ST_ERROR), $sformatf("drop %0d: frame open on B's bus as its link went down ends with status 5 (status %0d after %0d cycles)",
                                                     d, status, waited));
      end
      cycles_a(CUT_END_LIMIT);
      regs_b.link_status(lf, rf, deg, cdc);
      if (rf && bus_b_open) left_open_b++;
      if (monitor_a.in_frame) left_open_a++;
      check(!(rf && bus_b_open), $sformatf("drop %0d: no frame open on B's bus while its link is down", d));
      check(!monitor_a.in_frame, $sformatf("drop %0d: no frame open on A's bus while its lanes are dark", d));
      wait_link(20000, up, took);
      check(up, $sformatf("drop %0d: link back up", d));
      $display("[%0d] drop %0d: link back up, B's client has handed over %0d frames", cycle, d, driver_b.frames_sent);
      cycles_a(400);
      garble(0, 0);
      garble(1, 0);
      $display("[%0d] drop %0d: %0d frames cut by A's fault words, %0d delivered with status 5", cycle, d,
               bd_model_stat(0, STAT_FAULT_CUT) - cut_before, bd_model_stat(0, STAT_FAULT_CUT_ERROR) - error_before);
    end
    run_traffic(80000);
    bd_model_reset_watch(0, 0);
    bd_model_reset_watch(1, 0);

    // Summary
    stat_read(regs_b, 1, STAT_DROP_LINK_DOWN, drop1);
    stat_read(regs_b, 0, STAT_DROP_LINK_DOWN, tx_drop_b);
    stat_read(regs_a, 0, STAT_DROP_LINK_DOWN, tx_drop_a);
    $display("[%0d] B TX DROP_LINK_DOWN %0d; B's client handed over %0d frames, the model skipped %0d of them that were not on B's line",
             cycle, tx_drop_b, driver_b.frames_sent, bd_model_stat(1, STAT_CLIENT_SKIPPED));

    // The MAC drops whole a frame that starts while the link is down, and the IDLE words of B's remote fault cut the
    // frame open on B's line. Both are counted.
    $display("[%0d] B's line: %0d client frames cut by fault or IDLE words", cycle, bd_model_stat(1, STAT_CLIENT_CUT));
    $display("[%0d] A TX DROP_LINK_DOWN %0d; on A's line the model skipped %0d client frames and saw %0d cut", cycle,
             tx_drop_a, bd_model_stat(0, STAT_CLIENT_SKIPPED), bd_model_stat(0, STAT_CLIENT_CUT));
    check(bd_model_stat(1, STAT_CLIENT_SKIPPED) + bd_model_stat(1, STAT_CLIENT_CUT) == tx_drop_b,
          $sformatf("every client frame missing from B's line or cut there is counted in B TX DROP_LINK_DOWN (%0d missing, %0d cut, %0d counted)",
                    bd_model_stat(1, STAT_CLIENT_SKIPPED), bd_model_stat(1, STAT_CLIENT_CUT), tx_drop_b));
    $display("[%0d] %0d drops: %0d frames cut by A's fault words, %0d of them delivered, %0d with status 5; %0d frames open on B's bus at a drop, %0d ended with status 5, %0d with another status; left open on B %0d, on A %0d; B RX DROP_LINK_DOWN %0d",
             cycle, LINK_DROPS, bd_model_stat(0, STAT_FAULT_CUT) - cut0,
             bd_model_stat(0, STAT_FAULT_CUT_DELIVERED) - delivered0, bd_model_stat(0, STAT_FAULT_CUT_ERROR) - error0,
             open_at_drop, ended_error, ended_other, left_open_b, left_open_a, drop1 - drop0);
    check(bd_model_stat(0, STAT_FAULT_CUT_DELIVERED) - delivered0 > 0,
          "frames cut by fault words reached B's client bus");
    check(bd_model_stat(0, STAT_FAULT_CUT_ERROR) - error0 == bd_model_stat(0, STAT_FAULT_CUT_DELIVERED) - delivered0,
          "every cut frame on B's bus ended with status 5, never OK");
    check(open_at_drop > 0 && ended_error == open_at_drop, "every frame open on B's bus at a drop ended with status 5");
    check(left_open_b == 0 && left_open_a == 0, "no frame left open at a drop");

    // Nothing else in this traffic ends with status 5, so every such end is a frame open at a drop
    check(drop1 - drop0 == bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_ERROR)) - status5_0,
          $sformatf("B RX DROP_LINK_DOWN %0d counts every frame ended with status 5 at a drop (%0d)", drop1 - drop0,
                    bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_ERROR)) - status5_0));
    report_watch(0, 0);
    report_watch(1, 1);
    finish_both(1, 1);
  endtask

  // Marker period of the stale INIT_ACK case, long enough that the damaged marker codewords leave the lanes locked,
  // and the longest loss of the B to A line once A's lanes align again. The loss uses 16 to 18 symbol errors a
  // codeword, just past what the decoder corrects, so that few marker fields are hit.
  localparam int STALE_PERIOD_LOG2 = 6;
  localparam int STALE_LOSS_CYCLES = 1200;

  // MSG words of one kind on a line, and the ACK_CREDIT, NACK and INIT_ACK words that A's line carried from its link
  // drop until A took a new INIT
  localparam int STAT_MSG_KIND = 221;
  longint stale_early_msgs;
  bit stale_watch_done;

  function automatic longint answer_words(input int dir);
    return bd_model_stat(dir, STAT_MSG_KIND + 1) + bd_model_stat(dir, STAT_MSG_KIND + 2) +
        bd_model_stat(dir, STAT_MSG_KIND + 4);
  endfunction

  task automatic stale_watch();
    longint inits = bd_model_stat(1, STAT_RX_INITS);
    longint words = answer_words(0);
    stale_watch_done = 0;
    while (bd_model_stat(1, STAT_RX_INITS) == inits) @(posedge clk_a);
    stale_early_msgs = answer_words(0) - words;
    stale_watch_done = 1;
  endtask

  // Drop the frame that a client had open at its port's core reset, as the port has
  task automatic drop_open_frame(input bd_top_driver driver);
    if (driver.offset != 0) begin
      driver.head++;
      driver.offset = 0;
    end
    driver.in_frame = 0;
  endtask

  // Reset the core of one port or both with the lanes dark, and program the reset ports before the lanes return.
  // The port that is not reset sees a link drop, so its receiver forgets the epoch it answered.
  task automatic reset_cores(input bit reset_a, input bit reset_b, input int buffers[8]);
    u_chan_ab.cut = 1;
    u_chan_ba.cut = 1;
    driver_a.paused = 1;
    driver_b.paused = 1;
    a_if.tx_valid = 1'b0;
    b_if.tx_valid = 1'b0;
    #(period_a / 4.0);
    if (reset_a) begin
      a_core_n = 1'b0;
      a_if.cr_drained = 8'h00;
      bd_model_tx_restart(0);
    end
    if (reset_b) begin
      b_core_n = 1'b0;
      b_if.cr_drained = 8'h00;
      bd_model_tx_restart(1);
    end
    bd_model_rx_reset(0);
    bd_model_rx_reset(1);
    cycles_a(40);
    @(posedge clk_b);
    #(period_a / 4.0);
    a_core_n = 1'b1;
    b_core_n = 1'b1;
    $display("[%0d] core reset of %s released", cycle, reset_a && reset_b ? "A and B" : reset_a ? "A" : "B");
    repeat (3) @(posedge clk_a);
    fork
      if (reset_a) begin
        regs_a.lane_cfg(STALE_PERIOD_LOG2, 2);
        retry_regs(regs_a, 1, 1, buffers);
      end
      if (reset_b) begin
        regs_b.lane_cfg(STALE_PERIOD_LOG2, 2);
        retry_regs(regs_b, 1, 1, buffers);
      end
    join
    if (reset_a) drop_open_frame(driver_a);
    if (reset_b) drop_open_frame(driver_b);
  endtask

  // A stale INIT_ACK after a link drop while the partner resets its core and its INIT is lost. Both cores are reset
  // while A's client holds frames from B, so A takes B's first INIT and withholds the INIT_ACK until its client
  // drains. B's core is then reset again, which drops A's link, and A's client drains while A's lanes are dark. B
  // starts again with the epoch of its first INIT, and its first copies are lost while A's lanes align. An INIT_ACK
  // left from before the drop would answer them and start B's sender with no receive session at A, so the session
  // must start and B's frames must reach A's client.
  task automatic test_stale_init_ack();
    bit up;
    int took;
    int buffers[8];
    bit [7:0] lock, prbs_lock;
    bit align, skew_err;
    int skew;
    bit lf, rf, deg, cdc;
    longint rx_inits0, acks0, init_words0, delivered0, stale_acks;
    longint aligned_at, started_at;
    bit started;
    watchdog_limit = 400000;
    void'(equal_buffers(512, buffers));
    start_link(1, 1, STALE_PERIOD_LOG2, buffers, up);
    if (!up) return;

    // Let A's client hold the class 1 frames it gets from B
    credit_ba.release_delay[1] = 1000000;
    load(driver_b, "mixed.pcap", 1);
    for (int i = 0; i < 400 && credit_ba.release_due[1].size() == 0; i++) cycles_a(5);
    check(credit_ba.release_due[1].size() > 0, "A's client holds class 1 frames from B");
    credit_ab.checking = 0;
    credit_ba.checking = 0;
    garble(0, 1);
    garble(1, 1);

    // Reset both cores; A takes B's first INIT and holds its answer
    $display("[%0d] core reset of A and B, A's client holding %0d class 1 frames", cycle,
             credit_ba.release_due[1].size());
    rx_inits0 = bd_model_stat(1, STAT_RX_INITS);
    acks0 = bd_model_stat(1, STAT_INIT_ACKS);
    reset_cores(1, 1, buffers);
    u_chan_ab.cut = 0;
    u_chan_ba.cut = 0;
    wait_link(link_limit(STALE_PERIOD_LOG2), up, took);
    check(up, "link up after the reset of both cores");
    if (!up) return;
    for (int i = 0; i < 200 && bd_model_stat(1, STAT_RX_INITS) == rx_inits0; i++) cycles_a(50);
    check(bd_model_stat(1, STAT_RX_INITS) > rx_inits0, "B's first INIT after the reset reached A");
    cycles_a(2 * RETRY_RESEND);
    check(bd_model_stat(1, STAT_INIT_ACKS) == acks0,
          $sformatf("A withheld its INIT_ACK while its client held old frames (%0d sent)",
                    bd_model_stat(1, STAT_INIT_ACKS) - acks0));

    // Reset B again, and drain A's client only once A's link is down
    reset_cores(0, 1, buffers);
    lf = 0;
    for (int i = 0; i < 400 && !lf; i++) begin
      cycles_a(50);
      regs_a.link_status(lf, rf, deg, cdc);
    end
    check(lf, "A's link down with its lanes dark");
    fork
      stale_watch();
    join_none
    foreach (credit_ba.release_due[1][i]) credit_ba.release_due[1][i] = credit_ba.cycle_count + 1;
    credit_ba.release_delay[1] = 8;
    for (int i = 0; i < 200 && a_if.cr_drained != 8'hFF; i++) @(posedge clk_a);
    check(a_if.cr_drained == 8'hFF, "A's client drained every class while A's link was down");
    cycles_a(200);

    // Lose the B to A line for a while from the moment A's lanes align
    rx_inits0 = bd_model_stat(1, STAT_RX_INITS);
    acks0 = bd_model_stat(1, STAT_INIT_ACKS);
    init_words0 = bd_model_stat(1, STAT_INIT_WORDS);
    delivered0 = bd_model_stat(1, STAT_DELIVERED);
    u_chan_ab.cut = 0;
    u_chan_ba.cut = 0;
    align = 0;
    for (int i = 0; i < 20000 && !align; i++) regs_a.lane_status(lock, align, skew_err, skew, prbs_lock);
    check(align, "A's lanes aligned again");
    aligned_at = cycle;
    bd_model_damage(1, DMG_RANDOM, 16, 18, 1, 0);
    for (int i = 0; i < STALE_LOSS_CYCLES && bd_model_stat(1, STAT_INIT_WORDS) == init_words0; i++) cycles_a(1);
    cycles_a(20);
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
    stale_acks = bd_model_stat(1, STAT_RX_INITS) == rx_inits0 ? bd_model_stat(1, STAT_INIT_ACKS) - acks0 : 0;
    $display("[%0d] B to A line clean again %0d cycles after A aligned: %0d INIT words on B's line, %0d taken by A, %0d INIT_ACK words on A's line before A took an INIT",
             cycle, cycle - aligned_at, bd_model_stat(1, STAT_INIT_WORDS) - init_words0,
             bd_model_stat(1, STAT_RX_INITS) - rx_inits0, stale_acks);
    check(bd_model_stat(1, STAT_INIT_WORDS) > init_words0, "B sent an INIT while the B to A line was lost");
    check(stale_acks == 0, "no INIT_ACK from before the drop on A's line");

    // B's session must start with a later INIT copy
    wait_link(link_limit(STALE_PERIOD_LOG2), up, took);
    check(up, "link up after B's second core reset");
    started = 0;
    started_at = cycle;
    for (int i = 0; i < 4 * RETRY_RESEND / 50 && !started; i++) begin
      cycles_a(50);
      started = bd_model_stat(1, STAT_RX_INITS) > rx_inits0 && bd_model_stat(1, STAT_INIT_ACKS) > acks0;
    end
    $display("[%0d] A %s B's INIT %0d cycles after the link came up", cycle, started ? "answered" : "had not answered",
             cycle - started_at);
    check(started, $sformatf("A took a new INIT from B and answered it within %0d cycles", 4 * RETRY_RESEND));
    $display("[%0d] A's line carried %0d ACK_CREDIT, NACK and INIT_ACK words from its link drop until it took B's INIT",
             cycle, stale_early_msgs);
    check(stale_watch_done && stale_early_msgs == 0,
          "no ACK_CREDIT, NACK or INIT_ACK on A's line from its link drop until it took a new INIT");
    cycles_a(400);
    garble(0, 0);
    garble(1, 0);
    credit_ab.checking = 1;
    credit_ba.checking = 1;

    // Traffic both ways after the reset
    driver_a.paused = 0;
    driver_b.paused = 0;
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(80000);
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 0);
    check(bd_model_stat(1, STAT_DELIVERED) > delivered0,
          $sformatf("B's frames reach A's client after B's second reset (%0d delivered)",
                    bd_model_stat(1, STAT_DELIVERED) - delivered0));
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // Reset and gate tests by name; returns 0 for a name it does not know
  function automatic bit reset_test_known(input string name);
    case (name)
      "reset_open_held", "credit_gate_stats", "reset_core_lanes", "reset_phases_rx", "reset_phases_core",
          "reset_phases_rx_retry", "reset_phases_core_retry", "link_down_cut", "stale_init_ack":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_reset_test(input string name);
    case (name)
      "reset_open_held": test_reset_open_held();
      "credit_gate_stats": test_credit_gate_stats();
      "reset_core_lanes": test_reset_core_lanes();
      "reset_phases_rx": test_reset_phases(0, 0);
      "reset_phases_core": test_reset_phases(1, 0);
      "reset_phases_rx_retry": test_reset_phases(0, 1);
      "reset_phases_core_retry": test_reset_phases(1, 1);
      "link_down_cut": test_link_down_cut();
      "stale_init_ack": test_stale_init_ack();
      default: check(0, {"known test name ", name});
    endcase
  endtask
