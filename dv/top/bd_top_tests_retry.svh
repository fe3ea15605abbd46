// Retry, credit and counter tests

  localparam longint TIME_CYCLE = 64'h25A5A;

  bd_top_credit credit_ab;
  bd_top_credit credit_ba;
  int refresh_cycles = 1024;

  // Uncorrectable flags as the retry unit sees them, for the NACK latency
  always @(posedge clk_b) if (u_port_b.bd_cdc_uncorr === 1'b1) bd_model_uncorr(0, now_fs());
  always @(posedge clk_a) if (u_port_a.bd_cdc_uncorr === 1'b1) bd_model_uncorr(1, now_fs());

  // Timers, enables and buffers of one port
  task automatic retry_regs(input bd_top_regs regs, input bit retry, input bit credit, input int buffers[8]);
    regs.apb.write(BD_REG_LLR_ACK, 32'(8) << BD_LLR_ACK_FRAMES_LSB | 32'(64) << BD_LLR_ACK_TIME_LSB);
    regs.apb.write(BD_REG_LLR_REPLAY, 32'(RETRY_TIMEOUT));
    regs.apb.write(BD_REG_LLR_NACK, 32'(RETRY_RESEND));
    regs.apb.write(BD_REG_LLR_REFRESH, 32'(refresh_cycles));
    for (int c = 0; c < 8; c++) begin
      regs.apb.write(12'(BD_REG_CBF_TX_BUF + BD_REG_CBF_TX_BUF_STRIDE * c), 32'(buffers[c]));
      regs.apb.write(12'(BD_REG_CBF_RX_BUF + BD_REG_CBF_RX_BUF_STRIDE * c), 32'(buffers[c]));
    end
    regs.ctrl_bit(BD_CTRL_RETRY_EN_LSB, retry);
    regs.ctrl_bit(BD_CTRL_CREDIT_EN_LSB, credit);
  endtask

  // The first marker after the lanes are uncut can be a marker period away, and lock and the seeding marker take up
  // to three more, on top of the line delay
  function automatic int link_limit(input int period_log2);
    return 4 * int'($ceil(5.44 * real'(1 << period_log2))) + 20000;
  endfunction

  // Reset, program both ports, bring the link up and wait for both retry sessions
  task automatic start_link(input bit retry, input bit credit, input int period_log2, input int buffers[8],
                            output bit up);
    int took;
    bd_model_retry(0, retry);
    bd_model_retry(1, retry);

    // Keep the lanes dark while both ports are programmed, so that the link comes up with retry already on
    u_chan_ab.cut = 1;
    u_chan_ba.cut = 1;
    reset_all();
    regs_a.lane_cfg(period_log2, 2);
    regs_b.lane_cfg(period_log2, 2);
    fork
      retry_regs(regs_a, retry, credit, buffers);
      retry_regs(regs_b, retry, credit, buffers);
    join
    u_chan_ab.cut = 0;
    u_chan_ba.cut = 0;
    credit_ab = new(a_if, b_if, 0);
    credit_ba = new(b_if, a_if, 1);
    for (int c = 0; c < 8; c++) begin
      credit_ab.tx_buf[c] = buffers[c];
      credit_ab.rx_buf[c] = buffers[c];
      credit_ba.tx_buf[c] = buffers[c];
      credit_ba.rx_buf[c] = buffers[c];
    end
    credit_ab.run();
    credit_ba.run();
    wait_link(link_limit(period_log2), up, took);
    check(up, "link up on both ports");
    if (!up) return;
    cycles_a(int'(real'(1 << period_log2) * 5.44) + 100);
    if (retry) begin
      wait_session(5000, up);
      if (!up) return;
    end
    credit_ab.checking = credit;
    credit_ba.checking = credit;
    driver_a.obey_credit = credit;
    driver_b.obey_credit = credit;
  endtask

  // Both senders have their INIT_ACK once the model has seen it on the line
  task automatic wait_session(input int timeout, output bit up);
    longint start = cycle;
    up = 0;
    while (!up && cycle - start < timeout) begin
      cycles_a(50);
      up = bd_model_stat(0, STAT_INIT_ACKS) > 0 && bd_model_stat(1, STAT_INIT_ACKS) > 0;
    end
    check(up, $sformatf("INIT and INIT_ACK exchanged both ways (INIT A %0d B %0d, INIT_ACK A %0d B %0d)",
                        bd_model_stat(0, STAT_TX_INITS), bd_model_stat(1, STAT_TX_INITS),
                        bd_model_stat(0, STAT_INIT_ACKS), bd_model_stat(1, STAT_INIT_ACKS)));
  endtask

  function automatic int equal_buffers(input int units, output int buffers[8]);
    foreach (buffers[c]) buffers[c] = units;
    return units;
  endfunction

  task automatic no_damage();
    bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
  endtask

  // Make exactly the next codeword on a line uncorrectable. Damage switched on for a few cycles hits no codeword
  // when none starts in that time, so the model counts the codeword off instead.
  task automatic uncorrectable_once(input int dir);
    longint uncorr = bd_model_stat(dir, STAT_CW_UNCORR);
    bd_model_damage_next(dir, DMG_RANDOM, 20, 24, 1);
    for (int i = 0; i < 100 && bd_model_stat(dir, STAT_ONCE_LEFT) > 0; i++) cycles_a(1);
    cycles_a(12);
    check(bd_model_stat(dir, STAT_CW_UNCORR) == uncorr + 1,
          $sformatf("%s: the damaged codeword is uncorrectable by the model's decoder", dir == 0 ? "A to B" : "B to A"));
  endtask

  // Wait until every client frame of both directions has reached the partner, or the limit
  task automatic settle(input int limit);
    longint start = cycle;
    while (cycle - start < limit && (bd_model_stat(0, STAT_CLIENT_MISSING) > 0 || bd_model_stat(1, STAT_CLIENT_MISSING) > 0 ||
                                     driver_a.pending() > 0 || driver_b.pending() > 0))
      cycles_a(100);
    $display("[%0d] settled after %0d cycles, undelivered A to B %0d, B to A %0d", cycle, cycle - start,
             bd_model_stat(0, STAT_CLIENT_MISSING), bd_model_stat(1, STAT_CLIENT_MISSING));
    cycles_a(400);
  endtask

  // Exactly once and in order, with the retry activity of one direction
  task automatic check_retry(input int dir, input bit expect_replay, input bit no_drop);
    string name = dir == 0 ? "A to B" : "B to A";
    $display("[%0d] %s retry: %0d client frames delivered, duplicates %0d and future frames %0d dropped, %0d RETRY ends, %0d replayed frames, %0d ABORT words, %0d rewinds, %0d loss events (first copy hit in %0d), %0d credit or ACK words lost",
             cycle, name, bd_model_stat(dir, STAT_DELIVERED), bd_model_stat(dir, STAT_LINE_DUP),
             bd_model_stat(dir, STAT_LINE_FUTURE), bd_model_stat(dir, STAT_RX_RETRY),
             bd_model_stat(dir, STAT_LINE_REPLAYS), bd_model_stat(dir, STAT_LINE_ABORTS),
             bd_model_stat(dir, STAT_REWINDS), bd_model_stat(dir, STAT_NACK_EVENTS),
             bd_model_stat(dir, STAT_NACK_FIRST_HIT), bd_model_stat(dir, STAT_LOST_UPDATES));
    check(bd_model_stat(dir, STAT_ORDER_ERRORS) == 0,
          $sformatf("%s: each client frame delivered once and in order (%0d out of order or repeated)", name,
                    bd_model_stat(dir, STAT_ORDER_ERRORS)));
    check(bd_model_stat(dir, STAT_WINDOW_ERRORS) == 0, $sformatf("%s: every replayed START inside the window", name));
    check(bd_model_stat(dir, STAT_REPLAY_MISSING) == 0,
          $sformatf("%s: every loss event with frames to replay started a replay (%0d did not)", name,
                    bd_model_stat(dir, STAT_REPLAY_MISSING)));
    if (no_drop)
      check(bd_model_stat(dir, STAT_CLIENT_MISSING) == 0 && bd_model_stat(dir, STAT_SKIPPED_AT_DROP) == 0,
            $sformatf("%s: every client frame delivered (%0d missing, %0d skipped)", name,
                      bd_model_stat(dir, STAT_CLIENT_MISSING), bd_model_stat(dir, STAT_SKIPPED_AT_DROP)));
    if (expect_replay) check(bd_model_stat(dir, STAT_LINE_REPLAYS) > 0, $sformatf("%s: frames replayed", name));
  endtask

  // NACK and replay latency of the data of one direction
  task automatic report_retry_latency(input int dir);
    string data = dir == 0 ? "A to B" : "B to A";
    string receiver = dir == 0 ? "B" : "A";
    string sender = dir == 0 ? "A" : "B";
    $display("[%0d] %s: %0d uncorrectable flags, %0d NACK latency samples, %0d replay latency samples", cycle, data,
             bd_model_stat(dir, STAT_PULSES), bd_model_stat(dir, STAT_NACK_LAT_COUNT),
             bd_model_stat(dir, STAT_REPLAY_LAT_COUNT));
    check(bd_model_stat(dir, STAT_NACK_LAT_COUNT) > 0 && bd_model_stat(dir, STAT_PULSES_OPEN) == 0,
          $sformatf("%s: a NACK for every uncorrectable flag (%0d flags unanswered)", data,
                    bd_model_stat(dir, STAT_PULSES_OPEN)));
    if (bd_model_stat(dir, STAT_NACK_LAT_COUNT) > 0)
      measured($sformatf("NACK latency, %s uncorrectable flag to NACK on %s lanes", receiver, receiver),
               real'(bd_model_stat(dir, STAT_NACK_LAT_MAX)), 40.0, 1, "cycles");
    check(bd_model_stat(dir, STAT_REPLAY_LAT_COUNT) > 0, $sformatf("%s: replay latency measured", data));
    if (bd_model_stat(dir, STAT_REPLAY_LAT_COUNT) > 0)
      measured($sformatf("replay latency, NACK at %s lanes to replay START on %s lanes", sender, sender),
               real'(bd_model_stat(dir, STAT_REPLAY_LAT_MAX)), 48.0, 1, "cycles");
  endtask

  task automatic finish_retry(input bit traffic_a, input bit traffic_b, input bit no_drop);
    finish_both(traffic_a, traffic_b);
    check_retry(0, 0, no_drop);
    check_retry(1, 0, no_drop);
  endtask

  // Credit findings of one direction
  task automatic check_credit(input bd_top_credit credit);
    string name = credit.dir == 0 ? "A to B" : "B to A";
    $display("[%0d] %s credit client: %0d sessions rebased", cycle, name, credit.rebases);
    for (int c = 0; c < 8; c++)
      $display("[%0d] %s class %0d: %0d starts, gated %0d cycles, buffer peak %0d of %0d units, line count %0d", cycle,
               name, c, credit.starts[c], credit.gated_cycles[c], credit.max_occupancy[c], credit.rx_buf[c],
               bd_model_stat(credit.dir, STAT_CREDIT_LINE + c));
    check(credit.no_credit_starts == 0, $sformatf("%s: no class started a frame without credit (%0d did)", name,
                                                  credit.no_credit_starts));
    check(credit.overflows == 0, $sformatf("%s: no receiver buffer overflowed (%0d times)", name, credit.overflows));
    check(credit.invariant_errors == 0, $sformatf("%s: credits in flight plus held equal the buffer every cycle (%0d cycles failed)",
                                                  name, credit.invariant_errors));
  endtask

  // Words of one TX line that took the place of frame or gap words, read off the line. Inside a frame a MSG or IDLE
  // word stands in a SLOT when it is word 1 of a block, and each such word, any other IDLE inside a frame and each
  // IDLE above the deficit idle count in a gap cost 8 bytes of the rate window.
  task automatic report_slots(input int dir, input string what);
    longint words = bd_model_stat(dir, STAT_RATE_WORDS) + bd_model_stat(dir, STAT_RATE_DEBT);
    longint bytes = bd_model_stat(dir, STAT_RATE_BYTES) + bd_model_stat(dir, STAT_RATE_DIC);
    longint framed = bd_model_stat(dir, STAT_RATE_SLOT_WORDS);
    longint extra = bd_model_stat(dir, STAT_RATE_GAP_EXTRA);
    $display("[%0d] %s: over the run, %0d beats inside frames hold %0d MSG or IDLE words (%0d messages, %0d not at word 1 of a block)",
             cycle, what, bd_model_stat(dir, STAT_SLOT_BEATS), bd_model_stat(dir, STAT_SLOT_WORDS),
             bd_model_stat(dir, STAT_SLOT_MSGS), bd_model_stat(dir, STAT_SLOT_OFF_WORD1));
    $display("[%0d] %s: in the rate window, %0d beats inside frames hold %0d MSG or IDLE words (%0d messages, %0d not at word 1 of a block), and gaps hold %0d IDLE words above the deficit idle count, together %0d of the %0d bytes short of the line",
             cycle, what, bd_model_stat(dir, STAT_RATE_SLOT_BEATS), framed, bd_model_stat(dir, STAT_RATE_SLOT_MSGS),
             bd_model_stat(dir, STAT_RATE_SLOT_OFF_WORD1), extra, 8 * (framed + extra), 8 * words - bytes);
  endtask

  // Exact MAC rate of both TX lines over whole marker periods, and the words that SLOT beats took
  task automatic measure_rate(input int period_log2, input int window);
    rate_arm(period_log2, window);
    rate_wait_report(period_log2);
    report_slots(0, "A TX line");
    report_slots(1, "B TX line");
  endtask

  // Use case 2: single and runs of uncorrectable codewords both ways, lost ACKs, sequence wrap
  task automatic test_retry_uncorr();
    bit up;
    int buffers[8];
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 2, buffers, up);
    if (!up) return;
    load(driver_a, "min64.pcap", 9);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 2);
    while (driver_a.pending() > 0 || driver_b.pending() > 0) begin
      bd_model_damage(0, DMG_RANDOM, 16, 24, 31, 0);
      bd_model_damage(1, DMG_RANDOM, 16, 24, 47, 0);
      cycles_a(700);
      $display("[%0d] run of uncorrectable codewords A to B", cycle);
      bd_model_damage(0, DMG_RANDOM, 16, 24, 1, 0);
      cycles_a(18);
    end
    no_damage();
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check(bd_model_stat(0, STAT_DELIVERED) > 4096, $sformatf("A to B sequence numbers wrapped (%0d frames)",
                                                             bd_model_stat(0, STAT_DELIVERED)));
    check(bd_model_stat(0, STAT_LOST_UPDATES) > 0, "ACKs to A lost in uncorrectable codewords");
    check(bd_model_stat(0, STAT_LINE_REPLAYS) > 0 && bd_model_stat(1, STAT_LINE_REPLAYS) > 0, "both ways replayed");
    report_retry_latency(0);
    report_retry_latency(1);
  endtask

  // DR-01: a second NACK and a resend reach the sender during the replay of jumbo frames
  task automatic test_dr01();
    bit up;
    int buffers[8];
    longint replays;
    longint uncorr0;
    longint pulses0;
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 2, buffers, up);
    if (!up) return;
    regs_b.apb.write(BD_REG_LLR_NACK, 32'd200);
    load(driver_a, "jumbo.pcap", 3);
    cycles_a(300);
    replays = bd_model_stat(0, STAT_LINE_REPLAYS);
    uncorr0 = bd_model_stat(0, STAT_CW_UNCORR);
    pulses0 = bd_model_stat(0, STAT_PULSES);
    uncorrectable_once(0);
    for (int i = 0; i < 500 && bd_model_stat(0, STAT_LINE_REPLAYS) == replays; i++) cycles_a(1);
    check(bd_model_stat(0, STAT_LINE_REPLAYS) > replays, "the first loss started a replay");
    cycles_a(30);
    $display("[%0d] second loss inside the replay", cycle);
    uncorrectable_once(0);
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 0, 1);
    $display("[%0d] A to B: %0d uncorrectable codewords by the model, %0d uncorrectable flags at B, %0d replayed frames hit",
             cycle, bd_model_stat(0, STAT_CW_UNCORR) - uncorr0, bd_model_stat(0, STAT_PULSES) - pulses0,
             bd_model_stat(0, STAT_REPLAYS_DAMAGED));
    check(bd_model_stat(0, STAT_CW_UNCORR) - uncorr0 == 2 && bd_model_stat(0, STAT_PULSES) - pulses0 == 2,
          "two uncorrectable codewords, each flagged at B");
    check(bd_model_stat(0, STAT_REPLAYS_DAMAGED) > 0, "the second loss hit a replayed frame");
    check(bd_model_stat(0, STAT_LINE_ABORTS) > 0, "frames cut short by a replay ended with ABORT");
    check(bd_model_stat(0, STAT_NACK_EVENTS) >= 2, "two loss events");
    check(bd_model_stat(0, STAT_REWINDS) <= bd_model_stat(0, STAT_NACK_EVENTS),
          $sformatf("no replay without a new loss event (%0d rewinds, %0d events)", bd_model_stat(0, STAT_REWINDS),
                    bd_model_stat(0, STAT_NACK_EVENTS)));
    report_retry_latency(0);
  endtask

  // DR-02 and R6: NACK copies hit by correctable symbol errors
  task automatic test_nack_errors(input int hit_blocks);
    bit up;
    int buffers[8];
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 2, buffers, up);
    if (!up) return;
    bd_model_damage(1, DMG_MSG_WORD, hit_blocks, hit_blocks, 1, 0);
    bd_model_damage(0, DMG_RANDOM, 16, 24, 37, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(80000);
    no_damage();
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check(bd_model_stat(0, STAT_NACK_FIRST_HIT) > 0, "the first NACK copy of a loss event was hit");
    check(bd_model_stat(0, STAT_REWINDS) <= bd_model_stat(0, STAT_NACK_EVENTS),
          $sformatf("no second replay for one loss event (%0d rewinds, %0d events)", bd_model_stat(0, STAT_REWINDS),
                    bd_model_stat(0, STAT_NACK_EVENTS)));
    report_retry_latency(0);
    if (bd_model_stat(0, STAT_REPLAY_LAT_COUNT) > 0)
      measured("replay latency, first NACK copy at A lanes to replay START on A lanes",
               real'(bd_model_stat(0, STAT_REPLAY_LAT_FIRST_MAX)), 48.0, 1, "cycles");
  endtask

  // R3: the replayed copy of a lost frame is lost again
  task automatic test_lost_replay();
    bit up;
    int buffers[8];
    longint replays;
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 2, buffers, up);
    if (!up) return;
    load(driver_a, "jumbo.pcap", 2);
    for (int round = 0; round < 3; round++) begin
      cycles_a(200);
      replays = bd_model_stat(0, STAT_LINE_REPLAYS);
      uncorrectable_once(0);
      for (int i = 0; i < 100 && bd_model_stat(0, STAT_LINE_REPLAYS) == replays; i++) cycles_a(5);
      $display("[%0d] replay seen, losing it again", cycle);
      uncorrectable_once(0);
    end
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 0, 1);
    check(bd_model_stat(0, STAT_REPLAYS_DAMAGED) > 0,
          $sformatf("replayed frames lost again (%0d)", bd_model_stat(0, STAT_REPLAYS_DAMAGED)));
    report_retry_latency(0);
  endtask

  // R4 with retry on: the line stuck at zero in mid-frame
  task automatic test_retry_stuck_zero();
    bit up;
    int buffers[8];
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 2, buffers, up);
    if (!up) return;
    load(driver_a, "jumbo.pcap", 2);
    load(driver_b, "mixed.pcap", 1);
    cycles_a(300);
    bd_model_stuck(0, 3);
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check(bd_model_stat(0, STAT_RX_RETRY) > 0, "the frame on the dead line ended with RETRY");
    check(bd_model_stat(0, STAT_LINE_REPLAYS) > 0, "the frame was replayed");
    report_retry_latency(0);
  endtask

  // R5: TX and RX stamps of the accepted copy carry the same replay count
  task automatic test_retry_stamps();
    bit up;
    int buffers[8];
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 2, buffers, up);
    if (!up) return;
    void'(driver_a.add_pcap({CASES, "/mixed.pcap"}, 2, 7));
    foreach (driver_a.frames[i]) begin
      driver_a.frames[i].ts_req = 1;
      driver_a.frames[i].tag = i;
    end
    driver_a.idle_percent = 20;

    // Lose one codeword in 47 (256 cycles). From a lost codeword to the replayed START on the lanes can take
    // 126 cycles within the NACK and replay limits, and a 9,216-byte frame needs 73 more, so with a loss every
    // 125 cycles each replay of a long frame is hit again and the link makes no progress.
    bd_model_damage(0, DMG_RANDOM, 16, 24, 47, 0);
    run_traffic(80000);
    no_damage();
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 0, 1);
    $display("[%0d] stamp pairs %0d (%0d of replayed copies), replay count mismatches %0d, unpaired %0d, spread %0d",
             cycle, bd_model_stat(0, STAT_STAMP_PAIRS), bd_model_stat(0, STAT_STAMP_REPLAYED),
             bd_model_stat(0, STAT_STAMP_REPLAY_ERRORS), bd_model_stat(0, STAT_STAMP_UNPAIRED),
             bd_model_stat(0, STAT_STAMP_PAIR_SPREAD));
    check(bd_model_stat(0, STAT_STAMP_PAIRS) >= 100, "stamp pairs over at least 100 frames");
    check(bd_model_stat(0, STAT_STAMP_REPLAYED) > 0, "stamp pairs of replayed copies");
    check(bd_model_stat(0, STAT_STAMP_REPLAY_ERRORS) == 0, "RX stamp replay count equals the accepted copy's");
    check(bd_model_stat(0, STAT_STAMP_UNPAIRED) == 0, "a TX stamp with the same tag and replay count for every RX stamp");
    check(bd_model_stat(0, STAT_STAMP_PAIR_SPREAD) >= 0 && bd_model_stat(0, STAT_STAMP_PAIR_SPREAD) <= longint'(TIME_CYCLE),
          "RX less TX stamp of one transmission constant within the crossing's one cycle");
    report_retry_latency(0);
  endtask

  // Retry off: poisoned frames still end poisoned
  task automatic test_poison_no_retry();
    bit up;
    int buffers[8];
    void'(equal_buffers(128, buffers));
    start_link(0, 0, 2, buffers, up);
    if (!up) return;
    bd_model_damage(0, DMG_RANDOM, 16, 24, 6, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(60000);
    no_damage();
    cycles_a(400);
    finish_both(1, 1);
    check(bd_model_stat(0, STAT_RX_BAD_STATUS) > 0, "poisoned frames delivered with poisoned status");
    check(bd_model_stat(0, STAT_LINE_REPLAYS) == 0, "nothing replayed with retry off");
  endtask

  // Use case 3: minimum gap over all eight classes under credits, rate decided over whole marker periods
  task automatic test_credit_rate(input string file, input int copies);
    bit up;
    int buffers[8];
    int period_log2 = 4;
    int window = 8000;
    watchdog_limit = 300000;
    if ($value$plusargs("period=%d", period_log2) && period_log2 > 8) watchdog_limit = 600000;
    void'($value$plusargs("window=%d", window));
    void'(equal_buffers(512, buffers));
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;
    load(driver_a, file, copies);
    load(driver_b, file, copies);
    cycles_a(2000);
    measure_rate(period_log2, window);
    check(driver_a.pending() > 0 && driver_b.pending() > 0, "clients still had frames queued at the end of the window");
    driver_a.frames = driver_a.frames[0:driver_a.next_head];
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // Queue frames of a pcap file on a class driver, rotating the class
  task automatic load_classes(input bd_top_class_driver driver, input string file, input int copies);
    int count = bd_pcap_load({CASES, "/", file});
    int added = 0;
    for (int c = 0; c < copies; c++)
      for (int i = 0; i < count; i++) begin
        bd_top_frame f = new();
        f.bytes = new[bd_pcap_len(i)];
        foreach (f.bytes[k]) f.bytes[k] = 8'(bd_pcap_byte(i, k));
        f.cls = added % 8;
        driver.add_class(f);
        added++;
      end
  endtask

  function automatic bd_top_class_driver class_driver_a();
    bd_top_class_driver driver = new(a_if, 0);
    driver_a.paused = 1;
    fork
      driver.run_class();
    join_none
    return driver;
  endfunction

  // One class with a small buffer and a slow client is gated while seven run at full rate
  task automatic test_credit_gated();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    int period_log2 = 4;
    int window = 4000;
    watchdog_limit = 300000;
    if ($value$plusargs("period=%d", period_log2) && period_log2 > 8) watchdog_limit = 600000;
    void'($value$plusargs("window=%d", window));
    void'(equal_buffers(512, buffers));
    buffers[3] = 80;
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;

    // Give class 3 its full buffer from B to A, so that B's in-order client never waits behind a gated class
    regs_b.apb.write(12'(BD_REG_CBF_TX_BUF + BD_REG_CBF_TX_BUF_STRIDE * 3), 32'(512));
    regs_a.apb.write(12'(BD_REG_CBF_RX_BUF + BD_REG_CBF_RX_BUF_STRIDE * 3), 32'(512));
    credit_ba.tx_buf[3] = 512;
    credit_ba.rx_buf[3] = 512;
    credit_ab.release_delay[3] = 400;
    driver = class_driver_a();
    load_classes(driver, "mixed.pcap", 12);
    load(driver_b, "mixed.pcap", 12);
    cycles_a(2000);
    measure_rate(period_log2, window);
    begin
      bit queued = driver_b.pending() > 0;
      for (int c = 0; c < 8; c++) if (c != 3 && driver.queues[c].size() == 0) queued = 0;
      check(queued, "clients still had frames of every open class queued at the end of the window");
    end
    for (int i = 0; i < 400 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A client sent every frame (%0d left)", driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
    check(credit_ab.gated_cycles[3] > 0, "class 3 was gated");
    for (int c = 0; c < 8; c++)
      if (c != 3) check(credit_ab.gated_cycles[c] < credit_ab.gated_cycles[3] / 4, $sformatf("class %0d mostly open", c));
  endtask

  // DR-03: the last credit update and ACK of a quiet link are lost in uncorrectable codewords
  task automatic test_dr03();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    longint opened;
    longint start;
    int sessions_ab;
    int sessions_ba;
    int period_log2 = 4;
    refresh_cycles = 400;
    void'(equal_buffers(128, buffers));
    buffers[0] = 72;

    // At N = 16 the damage windows cover at most two marker codewords, so the lanes keep lock and only the
    // messages are lost
    void'($value$plusargs("period=%d", period_log2));
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;
    sessions_ab = credit_ab.rebases;
    sessions_ba = credit_ba.rebases;
    credit_ab.release_hold[0] = 1;
    driver = class_driver_a();
    for (int i = 0; i < 4; i++) begin
      bd_top_frame f = new();
      int count = bd_pcap_load({CASES, "/jumbo.pcap"});
      f.bytes = new[bd_pcap_len(i % count)];
      foreach (f.bytes[k]) f.bytes[k] = 8'(bd_pcap_byte(i % count, k));
      f.cls = 0;
      driver.add_class(f);
    end
    cycles_a(1500);
    check(credit_ab.starts[0] >= 1 && credit_ab.starts[0] <= 2 && !a_if.tx_credit_ok[0],
          $sformatf("class 0 gated once jumbo frames fill its buffer (%0d started)", credit_ab.starts[0]));

    // Lose everything B sends while the client frees the buffer
    bd_model_damage(1, DMG_RANDOM, 20, 24, 1, 0);
    cycles_a(10);
    credit_ab.release_hold[0] = 0;
    cycles_a(150);
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
    start = cycle;
    $display("[%0d] return line clean again, %0d credit or ACK words lost", cycle, bd_model_stat(0, STAT_LOST_UPDATES));
    check(bd_model_stat(0, STAT_LOST_UPDATES) > 0, "credit updates lost in uncorrectable codewords");
    opened = -1;
    for (int i = 0; i < 3 * refresh_cycles && opened < 0; i++) begin
      @(posedge clk_a);
      if (a_if.tx_credit_ok[0]) opened = cycle - start;
    end
    $display("[%0d] class 0 open again %0d cycles after the line recovered (refresh %0d cycles)", cycle, opened,
             refresh_cycles);
    check(opened >= 0 && opened <= refresh_cycles + 200, "a refresh reopens the class within one refresh period");

    // Lose the last ACK: poison the return line as the last frame reaches B
    for (int i = 0; i < 400 && (driver.class_pending() > 0 || bd_model_stat(0, STAT_CLIENT_MISSING) > 0); i++)
      cycles_a(5);
    bd_model_damage(1, DMG_RANDOM, 20, 24, 1, 0);
    cycles_a(200);
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
    $display("[%0d] last ACK window over, %0d credit or ACK words lost in all", cycle,
             bd_model_stat(0, STAT_LOST_UPDATES));
    cycles_a(2 * refresh_cycles);
    check(credit_ab.rebases == sessions_ab && credit_ba.rebases == sessions_ba,
          $sformatf("no new session, so the link never dropped (%0d and %0d new)", credit_ab.rebases - sessions_ab,
                    credit_ba.rebases - sessions_ba));
    check(bd_model_stat(0, STAT_UNACKED) == 0,
          $sformatf("every frame acknowledged on the line (%0d not)", bd_model_stat(0, STAT_UNACKED)));
    settle(3 * RETRY_TIMEOUT);
    check(driver.class_pending() == 0, "all four frames sent");
    finish_retry(1, 0, 1);
    check(bd_model_stat(0, STAT_LINE_REPLAYS) == 0, "lost ACKs repaired by the refresh, without a replay");
    check_credit(credit_ab);
  endtask

  // Every class admits exactly the frames its buffer holds, so no credit was granted twice or lost
  task automatic credit_probe(input bd_top_credit credit);
    bd_top_class_driver driver;
    longint starts0[8];
    void'(bd_pcap_load({CASES, "/jumbo.pcap"}));
    for (int c = 0; c < 8; c++) begin
      credit.release_hold[c] = 1;
      starts0[c] = credit.starts[c];
    end
    driver = class_driver_a();
    for (int c = 0; c < 8; c++)
      for (int i = 0; i < credit.tx_buf[c] / MAX_UNITS + 2; i++) begin
        bd_top_frame f = new();
        f.bytes = new[bd_pcap_len(0)];
        foreach (f.bytes[k]) f.bytes[k] = 8'(bd_pcap_byte(0, k));
        f.cls = c;
        driver.add_class(f);
      end
    cycles_a(3000);
    // tx_credit_ok may close one frame early, because it covers starts that can happen before it updates
    for (int c = 0; c < 8; c++)
      check(credit.starts[c] - starts0[c] <= credit.tx_buf[c] / MAX_UNITS &&
            credit.starts[c] - starts0[c] >= credit.tx_buf[c] / MAX_UNITS - 1,
            $sformatf("class %0d admits its buffer of %0d units: %0d jumbo frames, expected %0d or one less", c,
                      credit.tx_buf[c], credit.starts[c] - starts0[c], credit.tx_buf[c] / MAX_UNITS));
    for (int c = 0; c < 8; c++) credit.release_hold[c] = 0;
    for (int i = 0; i < 100 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, "probe frames all sent after release");
  endtask

  // DR-05 and R2: core reset of B with a received frame open on its client bus and frames held by its client,
  // or an RX reset of B in mid-traffic
  task automatic test_credit_reset(input bit core);
    bit up;
    int took;
    int buffers[8];
    logic [31:0] id;
    longint marks;
    string name = core ? "B core reset" : "B RX reset";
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
    credit_ab.checking = 0;
    credit_ba.checking = 0;
    marks = monitor_b.end_marks;
    garble(0, 1);
    garble(1, 1);
    #(period_a / 4.0);
    $display("[%0d] %s asserted", cycle, name);
    if (core) begin
      b_core_n = 1'b0;
      bd_model_tx_restart(1);
      bd_model_rx_reset(0);
    end else begin
      b_rx_n = 1'b0;
    end
    cycles_a(40);
    @(posedge clk_b);
    #(period_a / 4.0);
    b_core_n = 1'b1;
    b_rx_n = 1'b1;
    $display("[%0d] %s released", cycle, name);
    repeat (2) @(posedge clk_b);
    regs_b.apb.read(BD_REG_ID, id);
    check(id == BD_REG_ID_RESET, $sformatf("%s: ID read in the first cycle after reset returns %08h", name, id));

    // The held class 1 frames are released late, after the port has come back
    if (core) begin
      int buf_b[8] = buffers;
      regs_b.lane_cfg(2, 2);
      retry_regs(regs_b, 1, 1, buf_b);
    end
    credit_ab.release_delay[1] = 8;
    foreach (credit_ab.release_due[1][i]) credit_ab.release_due[1][i] = credit_ab.cycle_count + 600;
    wait_link(30000, up, took);
    check(up, $sformatf("%s: link back up", name));
    cycles_a(400);
    garble(0, 0);
    garble(1, 0);

    // Check the invariant again from the new session on
    credit_ab.checking = 1;
    credit_ba.checking = 1;
    if (core)
      check(monitor_b.end_marks == marks + 1 && monitor_b.first_is_mark,
            "first RX beat after the core reset is the end mark with error status");
    run_traffic(80000);
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 0);
    $display("[%0d] %s: B sent %0d frames after the reset and before its next INIT", cycle, name,
             bd_model_stat(1, STAT_STALE_STARTS));
    check(credit_ab.overflows == 0 && credit_ba.overflows == 0, "no receiver buffer overflowed over the reset");
    for (int i = 0; i < 40 && credit_ab.waiting() > 0; i++) cycles_a(100);
    cycles_a(3 * refresh_cycles);
    credit_probe(credit_ab);
    check_credit(credit_ab);
  endtask

  // Every statistics counter of both ports against the model after traffic with errors
  task automatic stat_read(input bd_top_regs regs, input bit rx, input int index, output longint value);
    logic [31:0] low, high;
    logic [11:0] base = rx ? BD_REG_RX_STAT : BD_REG_TX_STAT;
    regs.apb.read(12'(base + BD_REG_TX_STAT_STRIDE * index), low);
    regs.apb.read(12'(base + BD_REG_TX_STAT_STRIDE * index + 4), high);
    value = longint'({high, low});
  endtask

  task automatic compare_stats(input int dir);
    bd_top_regs tx_regs = dir == 0 ? regs_a : regs_b;
    bd_top_regs rx_regs = dir == 0 ? regs_b : regs_a;
    string names[14] = '{"FRAMES_OK", "FCS_ERR", "LEN_ERR", "POISONED", "BIN_64", "BIN_65_127", "BIN_128_255",
                         "BIN_256_511", "BIN_512_1023", "BIN_1024_1518", "BIN_1519_MAX", "CLIENT_ERR",
                         "DROP_LINK_DOWN", "BYTES_OK"};
    longint value;
    for (int i = 0; i < 14; i++) begin
      stat_read(tx_regs, 0, i, value);
      check(value == bd_model_stat(dir, STAT_TX_BANK + i),
            $sformatf("%s TX %s %0d, model %0d", dir == 0 ? "A" : "B", names[i], value,
                      bd_model_stat(dir, STAT_TX_BANK + i)));
      stat_read(rx_regs, 1, i, value);
      check(value == bd_model_stat(dir, STAT_RX_BANK + i),
            $sformatf("%s RX %s %0d, model %0d", dir == 0 ? "B" : "A", names[i], value,
                      bd_model_stat(dir, STAT_RX_BANK + i)));
    end
  endtask

  task automatic event_read(input bd_top_regs regs, input int index, output longint value);
    logic [31:0] low, high;
    regs.apb.read(12'(BD_REG_EV_STAT + BD_REG_EV_STAT_STRIDE * index), low);
    regs.apb.read(12'(BD_REG_EV_STAT + BD_REG_EV_STAT_STRIDE * index + 4), high);
    value = longint'({high, low});
  endtask

  // Unit event counters of one port. TX events come from its own line and RX events from the partner's line.
  task automatic compare_events(input int port, input bd_top_credit credit_tx, input bd_top_credit credit_rx);
    bd_top_regs regs = port == 0 ? regs_a : regs_b;
    string name = port == 0 ? "A" : "B";
    int tx = port;
    int rx = 1 - port;
    longint value[20];
    longint want;
    string names[20] = '{"TX_ABORT", "TX_DEBT_PAID", "TX_FILLER", "TX_TS_LOST", "TX_MSG_SENT", "TX_INJ_SYM",
                         "RX_RETRY", "RX_MSG_DROP", "RX_EMPTY_FRAME", "RX_VERDICT_BAD", "RX_OVERFLOW",
                         "LLR_NACK_SENT", "LLR_NACK_TAKEN", "LLR_REPLAY", "LLR_TIMEOUT", "LLR_DUP", "LLR_FUTURE",
                         "LLR_INIT", "CBF_DROP", "CBF_OVERFLOW"};
    longint msg_before;
    longint msg_after;

    // The refresh keeps sending messages, so TX_MSG_SENT is bounded by the line counts before and after the reads
    msg_before = bd_model_stat(tx, STAT_MSG_SENT);
    for (int i = 0; i < 20; i++) begin
      event_read(regs, i, value[i]);
      $display("[%0d] %s EV_STAT %0d %s = %0d", cycle, name, i, names[i], value[i]);
    end
    cycles_a(50);
    msg_after = bd_model_stat(tx, STAT_MSG_SENT);

    // Counts the model reads off the lines
    check(value[0] == bd_model_stat(tx, STAT_LINE_ABORTS),
          $sformatf("%s TX_ABORT %0d, ABORT words on its line %0d", name, value[0], bd_model_stat(tx, STAT_LINE_ABORTS)));
    check(value[4] >= msg_before && value[4] <= msg_after,
          $sformatf("%s TX_MSG_SENT %0d, messages on its line %0d before the reads and %0d after", name, value[4],
                    msg_before, msg_after));
    check(value[5] == bd_model_stat(tx, STAT_TX_INJ_SYM),
          $sformatf("%s TX_INJ_SYM %0d, symbols off the model's encoding %0d", name, value[5],
                    bd_model_stat(tx, STAT_TX_INJ_SYM)));
    check(value[6] == bd_model_stat(rx, STAT_RX_STATUS + int'(BD_ST_RETRY)),
          $sformatf("%s RX_RETRY %0d, RETRY ends on its client bus %0d", name, value[6],
                    bd_model_stat(rx, STAT_RX_STATUS + int'(BD_ST_RETRY))));

    // A frame whose first data word falls in an uncorrectable codeword also ends without a byte, at most one for
    // each such codeword
    want = bd_model_stat(rx, STAT_EMPTY_FRAMES);
    check(value[8] >= want && value[8] <= want + bd_model_stat(rx, STAT_CW_UNCORR),
          $sformatf("%s RX_EMPTY_FRAME %0d, frames without a byte on the partner's line %0d, plus at most %0d uncorrectable codewords",
                    name, value[8], want, bd_model_stat(rx, STAT_CW_UNCORR)));
    check(value[11] == bd_model_stat(tx, STAT_NACK_MSGS),
          $sformatf("%s LLR_NACK_SENT %0d, NACK messages on its line %0d", name, value[11],
                    bd_model_stat(tx, STAT_NACK_MSGS)));

    // A replay that a NACK restarts in its second cycle sends no START, so it leaves no rewind on the line
    check(value[13] >= bd_model_stat(tx, STAT_REWINDS),
          $sformatf("%s LLR_REPLAY %0d, at least the rewinds on its line %0d", name, value[13],
                    bd_model_stat(tx, STAT_REWINDS)));
    check(value[12] + value[14] == value[13],
          $sformatf("%s LLR_NACK_TAKEN %0d plus LLR_TIMEOUT %0d equal LLR_REPLAY %0d", name, value[12], value[14],
                    value[13]));
    check(value[15] == bd_model_stat(rx, STAT_LINE_DUP),
          $sformatf("%s LLR_DUP %0d, duplicates on the partner's line %0d", name, value[15],
                    bd_model_stat(rx, STAT_LINE_DUP)));

    // A beat can carry two future frames, and the counter counts beats
    want = bd_model_stat(rx, STAT_LINE_FUTURE);
    check(value[16] <= want && 2 * value[16] >= want,
          $sformatf("%s LLR_FUTURE %0d beats, future frames on the partner's line %0d", name, value[16], want));
    check(value[17] == bd_model_stat(tx, STAT_INIT_WORDS),
          $sformatf("%s LLR_INIT %0d, INIT words on its line %0d", name, value[17], bd_model_stat(tx, STAT_INIT_WORDS)));

    // Marker debt is paid only from idle words, at most one marker beat a marker codeword
    check(value[1] <= 16 * bd_model_stat(tx, STAT_MARKERS),
          $sformatf("%s TX_DEBT_PAID %0d, at most 16 for each of %0d markers", name, value[1],
                    bd_model_stat(tx, STAT_MARKERS)));

    // Events the stimulus cannot cause: no stamps requested, no bypass, a client that takes every beat and
    // releases every frame within a few cycles, and a client that obeys tx_credit_ok
    check(value[3] == 0, $sformatf("%s TX_TS_LOST %0d with no stamps requested", name, value[3]));
    check(value[9] == 0, $sformatf("%s RX_VERDICT_BAD %0d without bypass", name, value[9]));
    check(value[10] == 0, $sformatf("%s RX_OVERFLOW %0d", name, value[10]));
    check(value[18] == credit_tx.no_credit_starts,
          $sformatf("%s CBF_DROP %0d, starts without credit %0d", name, value[18], credit_tx.no_credit_starts));
    check(value[19] == credit_rx.overflows,
          $sformatf("%s CBF_OVERFLOW %0d, client buffer overflows %0d", name, value[19], credit_rx.overflows));
  endtask

  task automatic test_counters();
    bit up;
    int buffers[8];
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 2, buffers, up);
    if (!up) return;
    load(driver_a, "mixed.pcap", 2);
    load(driver_b, "mixed.pcap", 1);
    foreach (driver_a.frames[i]) driver_a.frames[i].err = i % 9 == 4;
    bd_model_damage(0, DMG_RANDOM, 16, 24, 37, 0);
    bd_model_damage(1, DMG_RANDOM, 0, 15, 1, 0);
    run_traffic(80000);
    no_damage();
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    compare_stats(0);
    compare_stats(1);
    check_counters(0);
    check_counters(1);
    compare_events(0, credit_ab, credit_ba);
    compare_events(1, credit_ba, credit_ab);
    report_retry_latency(0);
  endtask

  // RX DROP_LINK_DOWN: the B to A line goes dark while B receives a jumbo frame from A. A loses lock and sends fault
  // words in place of its stream, which cut A's frame in progress and take B's link down with that frame open on B's
  // client bus. The model marks the frames that fault words cut and sees how they are delivered.
  task automatic test_link_down(input bit retry);
    bit up;
    int took;
    int buffers[8];
    bit lf, rf, deg, cdc;
    longint drop0[2];
    longint cut0[2];
    longint cut_error0[2];
    longint cut_delivered0[2];
    longint starts0[2];
    longint value;
    string name = retry ? "retry on" : "retry off";
    void'(equal_buffers(128, buffers));
    if (retry) start_link(1, 0, 2, buffers, up);
    else start_short(up);
    if (!up) return;
    stat_read(regs_b, 1, 12, drop0[0]);
    stat_read(regs_a, 1, 12, drop0[1]);
    for (int dir = 0; dir < 2; dir++) begin
      cut0[dir] = bd_model_stat(dir, STAT_FAULT_CUT);
      cut_delivered0[dir] = bd_model_stat(dir, STAT_FAULT_CUT_DELIVERED);
      cut_error0[dir] = bd_model_stat(dir, STAT_FAULT_CUT_ERROR);
      starts0[dir] = bd_model_stat(dir, STAT_STARTS_WHILE_DOWN);
    end
    load(driver_a, "jumbo.pcap", 8);
    load(driver_b, "jumbo.pcap", 2);
    cycles_a(300);
    for (int i = 0; i < 400 && !monitor_b.in_frame; i++) cycles_a(1);
    check(monitor_b.in_frame, $sformatf("%s: a frame open on B's client bus as the B to A line goes dark", name));

    // Dark line for 300 codewords, about 1,600 cycles
    $display("[%0d] %s: B to A line dark", cycle, name);
    garble(0, 1);
    garble(1, 1);
    bd_model_stuck(1, 300);
    rf = 0;
    for (int i = 0; i < 60 && !rf; i++) begin
      cycles_a(25);
      regs_b.link_status(lf, rf, deg, cdc);
    end
    check(rf, $sformatf("%s: B receives remote fault while its own line is up", name));
    regs_a.link_status(lf, rf, deg, cdc);
    check(lf, $sformatf("%s: A raises local fault with its line dark", name));
    wait_link(20000, up, took);
    check(up, $sformatf("%s: link back up after the line returns", name));
    cycles_a(400);
    if (retry) wait_session(5000, up);
    garble(0, 0);
    garble(1, 0);
    run_traffic(80000);
    if (retry) begin
      settle(3 * RETRY_TIMEOUT);
      finish_retry(1, 1, 0);
    end else begin
      finish_both(1, 1);
    end

    // Predicted counts: with retry on every frame cut by the fault words counts once, as delivered with status 5 or
    // as discarded, and so does every start between the fault words and the next INIT. With retry off a cut frame
    // counts when the receive path gives it status 5.
    for (int dir = 0; dir < 2; dir++) begin
      string port = dir == 0 ? "B" : "A";
      longint cut = bd_model_stat(dir, STAT_FAULT_CUT) - cut0[dir];
      longint cut_delivered = bd_model_stat(dir, STAT_FAULT_CUT_DELIVERED) - cut_delivered0[dir];
      longint cut_error = bd_model_stat(dir, STAT_FAULT_CUT_ERROR) - cut_error0[dir];
      longint starts = bd_model_stat(dir, STAT_STARTS_WHILE_DOWN) - starts0[dir];
      longint want = retry ? cut + starts : cut_error;
      stat_read(dir == 0 ? regs_b : regs_a, 1, 12, value);
      value -= drop0[dir];
      $display("[%0d] %s: %0d frames to %s cut by fault words, %0d of them delivered, %0d with status 5, %0d starts between the fault words and the next INIT; RX DROP_LINK_DOWN %0d, expected %0d",
               cycle, name, cut, port, cut_delivered, cut_error, starts, value, want);
      if (retry) check(cut_error == cut_delivered, $sformatf("%s: every cut frame delivered to %s ends with status 5", name, port));
      check(value == want, $sformatf("%s: %s RX DROP_LINK_DOWN %0d, model %0d", name, port, value, want));
    end
    check(bd_model_stat(0, STAT_FAULT_CUT) - cut0[0] > 0 && bd_model_stat(0, STAT_FAULT_CUT_DELIVERED) - cut_delivered0[0] > 0,
          $sformatf("%s: A's frame in progress cut by its fault words and delivered in part to B", name));
  endtask

  // Retry and credit tests by name; returns 0 for a name it does not know
  function automatic bit retry_test_known(input string name);
    case (name)
      "retry_uncorr", "dr01_nack_in_replay", "dr02_nack_errors", "nack_symbol", "lost_replay", "retry_stuck_zero",
          "retry_stamps", "poison_no_retry", "credit_rate_64", "credit_rate_mixed", "credit_rate_jumbo",
          "credit_gated", "dr03_lost_update", "credit_reset_core", "credit_reset_rx", "counters", "link_down",
          "link_down_retry":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_retry_test(input string name);
    case (name)
      "retry_uncorr": test_retry_uncorr();
      "dr01_nack_in_replay": test_dr01();
      "dr02_nack_errors": test_nack_errors(15);
      "nack_symbol": test_nack_errors(8);
      "lost_replay": test_lost_replay();
      "retry_stuck_zero": test_retry_stuck_zero();
      "retry_stamps": test_retry_stamps();
      "poison_no_retry": test_poison_no_retry();
      "credit_rate_64": test_credit_rate("min64.pcap", 40);
      "credit_rate_mixed": test_credit_rate("mixed.pcap", 12);
      "credit_rate_jumbo": test_credit_rate("jumbo.pcap", 60);
      "credit_gated": test_credit_gated();
      "dr03_lost_update": test_dr03();
      "credit_reset_core": test_credit_reset(1);
      "credit_reset_rx": test_credit_reset(0);
      "counters": test_counters();
      "link_down": test_link_down(0);
      "link_down_retry": test_link_down(1);
      default: check(0, {"known test name ", name});
    endcase
  endtask
