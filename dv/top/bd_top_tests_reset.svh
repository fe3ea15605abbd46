// Core reset and credit gate tests

  import "DPI-C" function void bd_model_tx_gate(
    input int dir,
    input int drop
  );

  localparam int STAT_GATE_DROPS = 197;
  localparam int STAT_GATE_QUEUED = 198;
  localparam int STAT_DROP_LINK_DOWN = 12;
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

  // A long core reset of B in traffic. The interface states that the TX stream stops, so the partner loses lock,
  // and that the TX restarts afterwards, so the partner relocks. The line format states that the first two markers
  // after a TX reset carry a BIP of zero. What the lanes carry while the stream is stopped is not stated, so the
  // test reports it without a check.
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
    b_core_n = 1'b0;
    bd_model_tx_restart(1);
    lane_phase = 1;
    asserted = cycle;
    $display("[%0d] B core reset asserted for about 750 cycles", cycle);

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
    repeat (2) @(posedge clk_b);
    #1;
    lane_phase = 2;
    regs_b.lane_cfg(2, 2);

    report_lanes(1);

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

  // Reset and gate tests by name; returns 0 for a name it does not know
  function automatic bit reset_test_known(input string name);
    case (name)
      "reset_open_held", "credit_gate_stats", "reset_core_lanes": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_reset_test(input string name);
    case (name)
      "reset_open_held": test_reset_open_held();
      "credit_gate_stats": test_credit_gate_stats();
      "reset_core_lanes": test_reset_core_lanes();
      default: check(0, {"known test name ", name});
    endcase
  endtask
