// Relock, bypass and credit fault tests

  localparam int STAT_SPOILED_MARKERS = 230;
  localparam int STAT_FAULT_WORDS = 231;

  // Wait until every lane of B has lost lock, or the limit
  task automatic wait_lock_lost(input int limit, output bit lost);
    bit [7:0] lock, prbs_lock;
    bit align, skew_err;
    int skew;
    longint start = cycle;
    lost = 0;
    while (!lost && cycle - start < limit) begin
      cycles_a(20);
      regs_b.lane_status(lock, align, skew_err, skew, prbs_lock);
      lost = lock == 8'h00;
    end
    $display("[%0d] B lanes locked %02h after %0d cycles of spoiled markers", cycle, lock, cycle - start);
  endtask

  // Decoder counts of B against the model since a snapshot
  task automatic counter_snapshot(output longint port_count[3], output longint model_count[3]);
    regs_b.rx_count(BD_RXCNT_CORR_CW, port_count[0]);
    regs_b.rx_count(BD_RXCNT_UNCORR_CW, port_count[1]);
    regs_b.rx_count(BD_RXCNT_CORR_SYM, port_count[2]);
    model_count[0] = bd_model_stat(0, STAT_CW_CORRECTED);
    model_count[1] = bd_model_stat(0, STAT_CW_UNCORR);
    model_count[2] = bd_model_stat(0, STAT_SYM_CORRECTED);
  endtask

  // B loses lock to spoiled markers and relocks with no RX reset, five times, with symbol errors in about
  // a third of the codewords after each relock
  task automatic test_relock_errors();
    bit up;
    bit lost;
    int took;
    int period_log2 = 4;
    int period_cycles = int'(real'(1 << period_log2) * 5.44);
    string names[3] = '{"CORR_CW", "UNCORR_CW", "CORR_SYM"};
    int bad_rounds = 0;

    // Bring the link up with a lock-bad count of 2
    reset_all();
    regs_a.lane_cfg(period_log2, 2, 2);
    regs_b.lane_cfg(period_log2, 2, 2);
    wait_link(20000, up, took);
    check(up, "link up on both ports");
    if (!up) return;
    cycles_a(period_cycles + 100);

    for (int round = 1; round <= 5; round++) begin
      longint port0[3], model0[3], port1[3], model1[3];
      longint errors0, ok0, bad0;
      int wrong;

      // Spoil A's markers until B has lost every lane. The line is idle, because a frame that A drops at the link
      // drop leaves no trace on the line when no frame follows it there.
      cycles_a($urandom_range(period_cycles));
      garble(0, 1);
      garble(1, 1);
      u_chan_ab.spoil_markers(1 << period_log2);
      wait_lock_lost(20 * period_cycles, lost);
      check(lost, $sformatf("relock %0d: every lane of B lost lock", round));
      u_chan_ab.spoil_markers(0);

      // Relock without a reset, then clear the line of frames cut by the drop
      wait_link(20000, up, took);
      check(up, $sformatf("relock %0d: link back up", round));
      if (!up) return;
      cycles_a(period_cycles + 400);
      garble(0, 0);
      garble(1, 0);
      counter_snapshot(port0, model0);
      errors0 = bd_model_stat(0, STAT_RX_ERRORS);
      ok0 = bd_model_stat(0, STAT_RX_OK);
      bad0 = bd_model_stat(0, STAT_RX_BAD_STATUS);

      // Send jumbo frames back to back with 1 to 15 symbol errors in every third codeword
      bd_model_damage(0, DMG_RANDOM, 1, 15, 3, 0);
      load(driver_a, "jumbo.pcap", 4);
      while (driver_a.pending() > 0) cycles_a(100);
      cycles_a(200);
      bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
      cycles_a(600);

      // Compare this round's frames and counts
      counter_snapshot(port1, model1);
      wrong = int'(bd_model_stat(0, STAT_RX_ERRORS) - errors0);
      if (wrong > 0) bad_rounds++;
      $display("[%0d] relock %0d: %0d frames OK, %0d with a bad status, %0d not as the model expects", cycle, round,
               bd_model_stat(0, STAT_RX_OK) - ok0, bd_model_stat(0, STAT_RX_BAD_STATUS) - bad0, wrong);
      check(wrong == 0, $sformatf("relock %0d: every frame after the relock delivered exact (%0d were not)", round,
                                  wrong));
      for (int i = 0; i < 3; i++)
        check(port1[i] - port0[i] == model1[i] - model0[i],
              $sformatf("relock %0d: %s grew by %0d, model %0d", round, names[i], port1[i] - port0[i],
                        model1[i] - model0[i]));
      check(model1[0] > model0[0], $sformatf("relock %0d: codewords corrected", round));
    end
    $display("[%0d] %0d marker codewords spoiled, %0d of 5 relocks delivered wrong frames", cycle,
             bd_model_stat(0, STAT_SPOILED_MARKERS), bad_rounds);
    finish_both(1, 0);
  endtask

  // B's receiver in bypass gets FAULT(0x02) words in codewords with a detected error. First each is added
  // as a whole codeword with one symbol error in beat 0, then each comes from one symbol error on an IDLE or TERM 0
  // word.
  task automatic test_bypass_fault_word();
    bit up;
    bit lf, rf, deg, cdc;
    logic [31:0] irq;
    longint drops0, drops1, error0;
    longint start;

    // Judge every A-to-B codeword before its first bit reaches B. At N = 256 the marker debt leaves IDLE words
    // between frames sent back to back.
    bd_model_lookahead(0, 8);
    bring_up(8, 2, 30000, up);
    if (!up) return;
    regs_b.ctrl_bit(BD_CTRL_BYPASS_LSB, 1'b1);
    bd_model_bypass(0, 1);
    cycles_a(int'(256 * 5.44) + 100);
    regs_b.irq_clear(32'hFFFF_FFFF);
    stat_read(regs_b, 1, BD_STAT_DROP_LINK_DOWN, drops0);
    error0 = bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_ERROR));

    // Write ten FAULT words of each kind into frames sent back to back
    load(driver_a, "mixed.pcap", 4);
    cycles_a(300);
    for (int mode = 1; mode <= 2; mode++) begin
      longint words0 = bd_model_stat(0, STAT_FAULT_WORDS);
      start = cycle;
      bd_model_fault_word(0, mode, 10, 30);
      while (bd_model_stat(0, STAT_FAULT_WORDS) < words0 + 10 && cycle - start < 20000) cycles_a(50);
      $display("[%0d] %0d FAULT words of mode %0d written", cycle, bd_model_stat(0, STAT_FAULT_WORDS) - words0, mode);
      check(bd_model_stat(0, STAT_FAULT_WORDS) == words0 + 10, $sformatf("ten FAULT words of mode %0d written", mode));
    end
    bd_model_fault_word(0, 0, 0, 1);
    run_traffic(60000);

    // Check that B ignored every one of them
    regs_b.link_status(lf, rf, deg, cdc);
    regs_b.irq_status(irq);
    stat_read(regs_b, 1, BD_STAT_DROP_LINK_DOWN, drops1);
    check(!rf, "B LINK_STATUS.REMOTE_FAULT clear");
    check(!irq[BD_IRQ_STATUS_REMOTE_FAULT_LSB], "B IRQ_STATUS.REMOTE_FAULT clear");
    check(bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_ERROR)) == error0,
          $sformatf("no frame ended with status 5 at B (%0d did)",
                    bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_ERROR)) - error0));
    check(drops1 == drops0, $sformatf("B RX DROP_LINK_DOWN unchanged (%0d, was %0d)", drops1, drops0));
    check(bd_model_stat(0, STAT_RX_BAD_STATUS) > 0, "frames over the FAULT words delivered poisoned");
    finish_both(1, 0);
  endtask

  // Frame of random bytes
  // The EtherType is set to the local experimental value 0x88B5, because random bytes there
  // are often an 802.3 length past the end of the frame, which tshark flags as malformed.
  function automatic bd_top_frame random_frame(input int length, input int cls, input bit err);
    bd_top_frame f = new();
    f.bytes = new[length];
    foreach (f.bytes[k]) f.bytes[k] = 8'($urandom);
    if (length >= 14) begin
      f.bytes[12] = 8'h88;
      f.bytes[13] = 8'hB5;
    end
    f.cls = cls;
    f.err = err;
    return f;
  endfunction

  // Wait until B's client has released everything of A's frames and the counts have been refreshed
  task automatic wait_released(input int limit);
    longint start = cycle;
    while (credit_ab.waiting() > 0 && cycle - start < limit) cycles_a(100);
    check(credit_ab.waiting() == 0, $sformatf("B's client released every frame (%0d left)", credit_ab.waiting()));
    cycles_a(3 * refresh_cycles);
  endtask

  // Cycles in which A's tx_credit_ok[c] is low
  task automatic idle_gate_low(input int c, input int span, output int low);
    low = 0;
    repeat (span) begin
      @(posedge clk_a);
      if (!a_if.tx_credit_ok[c]) low++;
    end
  endtask

  // Frames that A's client marks bad, then bad and over-long frames of every length, on one class of 216
  // units. Once everything is released the class must hold its whole buffer, which is the only level at which
  // tx_credit_ok stays high while idle.
  task automatic test_credit_bad_frames();
    bit up;
    int buffers[8];
    int c = 5;
    int low;
    int line;
    void'(equal_buffers(216, buffers));
    start_link(1, 1, 4, buffers, up);
    if (!up) return;

    // Send 40 frames of 253 bytes with tx_err
    for (int i = 0; i < 40; i++) driver_a.add(random_frame(253, c, 1));
    run_traffic(40000);
    wait_released(20000);
    idle_gate_low(c, 100, low);
    $display("[%0d] class %0d after 40 bad frames: %0d units held by the model's count", cycle, c, credit_ab.held(c));
    check(low == 0, $sformatf("after 40 bad frames A's tx_credit_ok[%0d] high while idle (low in %0d of 100 cycles)", c,
                              low));

    // Send 300 bad or over-long frames of random length
    for (int i = 0; i < 300; i++) begin
      int length = $urandom_range(9400, 1);
      driver_a.add(random_frame(length, c, length <= 9212 || $urandom_range(1)));
    end
    run_traffic(150000);
    settle(3 * RETRY_TIMEOUT);
    wait_released(20000);

    // Watch the idle gate, then compare the model's count with what B's client released
    idle_gate_low(c, 200, low);
    line = credit_ab.line_count(c);
    $display("[%0d] class %0d: %0d units delivered and %0d released at B, count %0d on the line, %0d units held by the model's count",
             cycle, c, credit_ab.delivered[c], credit_ab.released[c], line, credit_ab.held(c));
    check(line == int'(credit_ab.released[c] & 16'hFFFF), "B's released count of the class reached A");
    check(credit_ab.held(c) == 216, $sformatf("class %0d holds its buffer of 216 units (%0d)", c, credit_ab.held(c)));
    check(low == 0, $sformatf("A's tx_credit_ok[%0d] high while idle (low in %0d of 200 cycles)", c, low));
    finish_retry(0, 0, 1);
    check_credit(credit_ab);
  endtask

  // Credit flow control switched on at both ports after 300 frames have run with it off, then B's client
  // keeps every frame while A's client obeys tx_credit_ok
  task automatic test_credit_enable_running();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    longint overflow;
    longint overflows0;
    longint starts;
    longint quiet;
    void'(equal_buffers(600, buffers));
    start_link(1, 0, 4, buffers, up);
    if (!up) return;

    // Run 300 frames of 64 to 3,063 bytes on random classes with credit off
    driver = class_driver_a();
    for (int i = 0; i < 300; i++) driver.add_class(random_frame($urandom_range(3059, 60), $urandom_range(7), 0));
    for (int i = 0; i < 400 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A's client sent the first 300 frames (%0d left)",
                                                 driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    wait_released(20000);

    // Switch credit on at both ports and keep every frame at B
    regs_a.ctrl_bit(BD_CTRL_CREDIT_EN_LSB, 1'b1);
    regs_b.ctrl_bit(BD_CTRL_CREDIT_EN_LSB, 1'b1);
    $display("[%0d] CREDIT_EN set at both ports", cycle);
    for (int k = 0; k < 8; k++) begin
      credit_ab.release_hold[k] = 1;
      credit_ab.max_occupancy[k] = credit_ab.occupancy[k];
    end
    overflows0 = credit_ab.overflows;

    // Send frames of 3,004 to 9,216 bytes until the gates stop them
    for (int i = 0; i < 320; i++) driver.add_class(random_frame($urandom_range(9212, 3000), $urandom_range(7), 0));
    quiet = 0;
    while (quiet < 3000 && driver.class_pending() > 0) begin
      starts = driver.frames_sent;
      cycles_a(100);
      quiet = driver.frames_sent == starts ? quiet + 100 : 0;
    end
    for (int k = 0; k < 8; k++)
      $display("[%0d] class %0d: B holds %0d units, peak %0d of 600", cycle, k, credit_ab.occupancy[k],
               credit_ab.max_occupancy[k]);
    begin
      int peak = 0;
      for (int k = 0; k < 8; k++) if (credit_ab.max_occupancy[k] > peak) peak = credit_ab.max_occupancy[k];
      check(peak <= 600, $sformatf("B never held more than 600 units of a class (peak %0d)", peak));
    end
    check(credit_ab.overflows == overflows0,
          $sformatf("B's client buffer never overflowed (%0d times)", credit_ab.overflows - overflows0));
    event_read(regs_b, 19, overflow);
    check(overflow == 0, $sformatf("B CBF_OVERFLOW %0d", overflow));

    // Release everything and let the rest through
    for (int k = 0; k < 8; k++) credit_ab.release_hold[k] = 0;
    for (int i = 0; i < 600 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A's client sent every frame (%0d left)", driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 0, 1);
  endtask

  function automatic bit fault_test_known(input string name);
    case (name)
      "relock_errors", "bypass_fault_word", "credit_bad_frames", "credit_enable_running": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_fault_test(input string name);
    case (name)
      "relock_errors": test_relock_errors();
      "bypass_fault_word": test_bypass_fault_word();
      "credit_bad_frames": test_credit_bad_frames();
      "credit_enable_running": test_credit_enable_running();
      default: check(0, {"known test name ", name});
    endcase
  endtask
