// Top-level tests

  localparam string CASES = "dv/tests/cases";
  localparam int RETRY_TIMEOUT = 3000;
  localparam int RETRY_RESEND = 1500;

  // Allow loss in one direction while a test breaks its line on purpose
  function automatic void garble(input int dir, input bit on);
    bd_model_garble(dir, on);
    obs_quiet[dir == 0 ? 1 : 0] = on;
  endfunction

  // Common start with the short marker period
  task automatic start_short(output bit up);
    bring_up(2, 2, 20000, up);
  endtask

  // Start at N = 16, the shortest period at which 32 cycles of skew can be paired
  task automatic start_skew(output bit up);
    bring_up(4, 2, 20000, up);
  endtask

  task automatic load(input bd_top_driver driver, input string file, input int copies);
    void'(driver.add_pcap({CASES, "/", file}, copies, 7));
  endtask

  task automatic finish_both(input bit traffic_a, input bit traffic_b);
    check_direction(0, traffic_a);
    check_direction(1, traffic_b);
    report_tx_latency(0);
    report_tx_latency(1);
  endtask

  // Use case 1: every codeword with 0 to 16 errors, latency by error count at equal clocks, then again
  // with B's clock 200 ppm slow, where the crossing may add its one cycle
  task automatic test_rx_latency();
    bit up;
    start_short(up);
    if (!up) return;
    bd_model_damage(0, DMG_RANDOM, 0, 16, 1, 0);
    bd_model_damage(1, DMG_RANDOM, 0, 15, 1, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(60000);
    bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
    cycles_a(600);
    finish_both(1, 1);
    report_latency(0, 56, "RX");
    for (int b = 0; b < 3; b++)
      check(bd_model_stat(0, STAT_LAT_BUCKET + 3 * b) > 0, $sformatf("latency measured in error class %0d", b));
    check_counters(0);
    check_counters(1);

    // Offset B's clock, so that the crossing drifts through every phase during the traffic
    period_b = CORE_PERIOD * (1.0 + 200.0e-6);
    bd_model_clocks(0, longint'(period_a * 1000.0), longint'(period_b * 1000.0));
    bd_model_clocks(1, longint'(period_b * 1000.0), longint'(period_a * 1000.0));
    $display("[%0d] B clock now %0.4f ps against A %0.4f ps", cycle, period_b, period_a);
    cycles_a(1000);
    bd_model_latency_reset(0);
    bd_model_damage(0, DMG_RANDOM, 0, 16, 1, 0);
    load(driver_a, "mixed.pcap", 3);
    run_traffic(60000);
    bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    cycles_a(600);
    finish_both(1, 0);
    report_latency(0, 56, "RX with a clock offset", 1);
    for (int b = 0; b < 3; b++)
      check(bd_model_stat(0, STAT_LAT_BUCKET + 3 * b) > 0,
            $sformatf("latency with a clock offset measured in error class %0d", b));
    check_counters(0);
  endtask

  // DR-08: bypass latency and detected errors in the first beat of every 7th codeword, then one such
  // codeword alone inside jumbo frames
  task automatic test_bypass_latency();
    bit up;
    longint bad0;
    start_short(up);
    if (!up) return;
    regs_a.ctrl_bit(BD_CTRL_BYPASS_LSB, 1'b1);
    regs_b.ctrl_bit(BD_CTRL_BYPASS_LSB, 1'b1);
    cycles_a(200);
    bd_model_bypass(0, 1);
    bd_model_bypass(1, 1);
    bd_model_damage(0, DMG_FIRST_BEAT, 1, 2, 7, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(60000);
    bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    cycles_a(400);
    finish_both(1, 1);
    check(bd_model_stat(0, STAT_RX_BAD_STATUS) > 0, "frames with a detected error delivered poisoned in bypass");
    report_latency(0, 24, "RX bypass");

    // Damage the codewords that start in a window of six cycles, which is one or two of them
    bad0 = bd_model_stat(0, STAT_RX_BAD_STATUS);
    load(driver_a, "jumbo.pcap", 2);
    cycles_a(300);
    bd_model_damage(0, DMG_FIRST_BEAT, 1, 1, 1, 0);
    cycles_a(6);
    bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    run_traffic(60000);
    finish_both(1, 1);
    $display("[%0d] one detected error in a first beat: %0d frames poisoned", cycle,
             bd_model_stat(0, STAT_RX_BAD_STATUS) - bad0);
    check(bd_model_stat(0, STAT_RX_BAD_STATUS) > bad0, "the jumbo frame over a first-beat error is poisoned");
    report_latency(0, 24, "RX bypass");
  endtask

  // Use case 3 and DR-09: MAC rate at minimum gap at the product marker period
  // MAC bytes and time at the last frame end of one side, so that a window holds whole frames only
  function automatic void rate_mark(input bit rx, input bd_top_driver driver, input bd_top_monitor monitor,
                                    output longint bytes, output longint fs);
    bytes = rx ? monitor.eop_mac_bytes : driver.eop_mac_bytes;
    fs = rx ? monitor.eop_fs : driver.eop_fs;
  endfunction

  task automatic report_rate(input string what, input longint bytes0, input longint fs0, input longint bytes1,
                             input longint fs1, input real resolution);
    real rate = real'(bytes1 - bytes0) * 8.0 / (real'(fs1 - fs0) * 1.0e-15) * 1.0e-9;
    $display("[%0d] %s: %0d MAC bytes in %0.3f us, %0.3f Gb/s, resolution %0.3f Gb/s", cycle, what, bytes1 - bytes0,
             real'(fs1 - fs0) * 1.0e-9, rate, resolution);
  endtask

  // Use case 3 and DR-09: MAC rate at minimum gap, at the product marker period unless +period is given
  task automatic test_throughput(input string file, input int copies);
    bit up;
    longint window = 45000;
    int period_log2 = 13;
    longint bytes0[4], fs0[4], bytes1[4], fs1[4];
    string names[4] = '{"A TX MAC rate", "B RX MAC rate", "B TX MAC rate", "A RX MAC rate"};
    real resolution;
    watchdog_limit = 400000;

    // Take the marker period and window from the test options, with a shorter watchdog for short periods
    if ($value$plusargs("period=%d", period_log2)) watchdog_limit = 100000;
    void'($value$plusargs("window=%d", window));
    $display("[%0d] marker period %0d codewords, window %0d cycles", cycle, 1 << period_log2, window);
    bring_up(period_log2, 2, 150000, up);
    if (!up) return;
    load(driver_a, file, copies);
    load(driver_b, file, copies);

    // Measure between frame ends over a window longer than one marker period (44,565 cycles at N = 8,192)
    cycles_a(2000);
    rate_arm(period_log2, int'(window));
    rate_mark(0, driver_a, monitor_a, bytes0[0], fs0[0]);
    rate_mark(1, driver_b, monitor_b, bytes0[1], fs0[1]);
    rate_mark(0, driver_b, monitor_b, bytes0[2], fs0[2]);
    rate_mark(1, driver_a, monitor_a, bytes0[3], fs0[3]);
    cycles_a(int'(window));
    rate_mark(0, driver_a, monitor_a, bytes1[0], fs1[0]);
    rate_mark(1, driver_b, monitor_b, bytes1[1], fs1[1]);
    rate_mark(0, driver_b, monitor_b, bytes1[2], fs1[2]);
    rate_mark(1, driver_a, monitor_a, bytes1[3], fs1[3]);
    $display("[%0d] throughput window %0d cycles of A's clock (%0.1f us) with %s", cycle, window,
             real'(window) * CORE_PERIOD * 1.0e-6, file);

    // The client buses stall for a marker beat and catch up over the next IDLE words, so a count between frame
    // ends is uncertain by one beat (128 bytes) at each end of the window
    for (int m = 0; m < 4; m++) begin
      resolution = 256.0 * 8.0 / (real'(fs1[m] - fs0[m]) * 1.0e-15) * 1.0e-9;
      report_rate({names[m], ", ", file}, bytes0[m], fs0[m], bytes1[m], fs1[m], resolution);
    end

    // Decide the rate on the lines, where whole frames are counted between marker codewords
    rate_wait_report(period_log2);
    check(driver_a.pending() > 0 && driver_b.pending() > 0, "clients still had frames queued at the end of the window");

    // Stop the clients and let the line drain
    driver_a.frames = driver_a.frames[0:driver_a.next_head];
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    run_traffic(20000);
    finish_both(1, 1);
  endtask

  // Use case 3: client to lanes with a lightly loaded bus
  task automatic test_tx_latency();
    bit up;
    start_short(up);
    if (!up) return;
    driver_a.idle_percent = 80;
    driver_b.idle_percent = 80;
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "min64.pcap", 1);
    run_traffic(100000);
    finish_both(1, 1);
    check(bd_model_stat(0, STAT_TX_LAT_COUNT) > 0, "TX latency measured");
    measured("TX latency A, client beat to first frame byte on lanes", real'(bd_model_stat(0, STAT_TX_LAT_MAX)), 24.0,
             1, "cycles");
    measured("TX latency B, client beat to first frame byte on lanes", real'(bd_model_stat(1, STAT_TX_LAT_MAX)), 24.0,
             1, "cycles");
  endtask

  // Random skew up to 32 cycles, lane order and bit offset on both directions
  function automatic void shape_lanes(input int dir, input int max_late_lane);
    int skew[8], offset[8], perm[8];
    int late = $urandom_range(7);
    int early = (late + 1 + $urandom_range(6)) % 8;
    for (int l = 0; l < 8; l++) begin
      skew[l] = $urandom_range(31);
      offset[l] = $urandom_range(124);
      perm[l] = l;
    end
    skew[early] = 0;
    offset[early] = 0;
    if (max_late_lane) begin
      skew[late] = 32;
      offset[late] = 0;
    end
    perm.shuffle();
    if (dir == 0) u_chan_ab.configure(skew, offset, perm);
    else u_chan_ba.configure(skew, offset, perm);
    $display("[%0d] channel %0d: skew %p, offset %p, lane map %p", cycle, dir, skew, offset, perm);
  endfunction

  task automatic check_map(input int dir);
    bit [23:0] map;
    bit ok = 1;
    bd_top_regs regs = dir == 0 ? regs_b : regs_a;
    regs.lane_map(map);
    for (int p = 0; p < 8; p++) begin
      int want = dir == 0 ? u_chan_ab.perm[p] : u_chan_ba.perm[p];
      if (int'(map[3*p+:3]) != want) ok = 0;
    end
    check(ok, $sformatf("lane map %06h matches the channel order", map));
  endtask

  // Use case 4: lock under skew, reordering and clock offset
  task automatic test_bringup();
    bit up;
    bit [7:0] lock, prbs_lock;
    bit align, skew_err;
    int skew;
    shape_lanes(0, 1);
    shape_lanes(1, 1);
    start_skew(up);
    if (!up) return;
    check_map(0);
    check_map(1);
    regs_b.lane_status(lock, align, skew_err, skew, prbs_lock);
    $display("[%0d] B reports skew %0d cycles", cycle, skew);
    check(skew >= 31 && skew <= 33, $sformatf("B skew register %0d for a 32-cycle skew", skew));
    bd_model_damage(0, DMG_RANDOM, 0, 15, 1, 0);
    bd_model_damage(1, DMG_RANDOM, 0, 15, 1, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(60000);
    finish_both(1, 1);
  endtask

  // DR-10 and DR-12: minimum-gap traffic at a clock offset
  task automatic test_ppm(input int copies);
    bit up;
    bit lf, rf, deg, cdc;
    real drift;
    watchdog_limit = 600000;
    start_short(up);
    if (!up) return;
    load(driver_a, "min64.pcap", copies);
    load(driver_b, "min64.pcap", copies);
    run_traffic(500000);
    drift = real'(cycle) * (period_b - period_a) / period_a;
    $display("[%0d] clock drift over the run: %0.2f cycles", cycle, drift);
    regs_a.link_status(lf, rf, deg, cdc);
    check(!cdc, "A crossing error flag clear");
    regs_b.link_status(lf, rf, deg, cdc);
    check(!cdc, "B crossing error flag clear");
    finish_both(1, 1);
  endtask

  // Corner case: the late lane at exactly 32 cycles of skew
  task automatic test_marker_max_skew();
    bit up;
    int skew[8] = '{0, 0, 0, 0, 0, 0, 0, 32};
    int offset[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int perm[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    u_chan_ab.configure(skew, offset, perm);
    skew = '{32, 0, 0, 0, 0, 0, 0, 0};
    u_chan_ba.configure(skew, offset, perm);
    start_skew(up);
    if (!up) return;
    bd_model_damage(0, DMG_RANDOM, 0, 15, 1, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(60000);
    finish_both(1, 1);
  endtask

  // Skew beyond 32 cycles is reported
  task automatic test_skew_over();
    bit up;
    bit [7:0] lock, prbs_lock;
    bit align, skew_err;
    int skew_now;
    int took;
    int skew[8] = '{0, 0, 0, 34, 0, 0, 0, 0};
    int offset[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int perm[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    u_chan_ab.configure(skew, offset, perm);
    reset_all();
    regs_a.lane_cfg(4, 2);
    regs_b.lane_cfg(4, 2);
    cycles_a(3000);
    regs_b.lane_status(lock, align, skew_err, skew_now, prbs_lock);
    check(!align, "B not aligned with 34 cycles of skew");
    check(skew_err, "B reports the skew error");
    skew = '{0, 0, 0, 32, 0, 0, 0, 0};
    u_chan_ab.configure(skew, offset, perm);
    wait_link(20000, up, took);
    check(up, "link up after the skew drops to 32 cycles");
  endtask

  // PRBS31 with raw bit errors counted per lane
  task automatic test_prbs();
    bit up;
    bit [7:0] lock, prbs_lock;
    bit align, skew_err;
    int skew;
    longint start_count[8], end_count[8];
    bit exact = 1, triple = 1;
    expect_codewords = 0;
    reset_all();
    regs_a.ctrl_bit(BD_CTRL_PRBS_TX_EN_LSB, 1'b1);
    regs_b.ctrl_bit(BD_CTRL_PRBS_RX_EN_LSB, 1'b1);
    cycles_a(500);
    regs_b.lane_status(lock, align, skew_err, skew, prbs_lock);
    check(prbs_lock == 8'hFF, $sformatf("B PRBS lock %02h", prbs_lock));
    for (int l = 0; l < 8; l++) regs_b.rx_count(BD_RXCNT_PRBS_ERR + l, start_count[l]);
    u_chan_ab.flip_period = 37;
    cycles_a(4000);
    u_chan_ab.flip_period = 0;
    cycles_a(300);
    for (int l = 0; l < 8; l++) begin
      regs_b.rx_count(BD_RXCNT_PRBS_ERR + l, end_count[l]);
      $display("[%0d] lane %0d: %0d bits flipped, %0d PRBS errors counted", cycle, l, u_chan_ab.flips[l],
               end_count[l] - start_count[l]);
      if (end_count[l] - start_count[l] != u_chan_ab.flips[l]) exact = 0;
      if (end_count[l] - start_count[l] != 3 * u_chan_ab.flips[l]) triple = 0;
    end
    check(exact || triple, $sformatf("PRBS error counts match the flipped bits (%s)",
                                     exact ? "one per flip" : triple ? "three per flip" : "neither"));
  endtask

  // Symbol error injection in A's transmitter
  task automatic test_inject();
    bit up;
    start_short(up);
    if (!up) return;
    regs_a.injection(1'b1, 8, 0, 0, 3);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(60000);
    regs_a.injection(1'b0, 0, 0, 0, 0);
    cycles_a(400);
    finish_both(1, 1);
    $display("[%0d] injected: %0d codewords, %0d symbols", cycle, bd_model_stat(0, STAT_TX_INJ_CW),
             bd_model_stat(0, STAT_TX_INJ_SYM));
    check(bd_model_stat(0, STAT_TX_INJ_CW) > 0, "A injected symbol errors");
    $display("[%0d] injected codewords with the most symbols (%0d): %0d", cycle, bd_model_stat(0, STAT_TX_INJ_MAX),
             bd_model_stat(0, STAT_TX_INJ_AT_MAX));

    // Enable and disable land in mid-codeword, so the first and last injected codewords can be short
    check(bd_model_stat(0, STAT_TX_INJ_MAX) == 8 && bd_model_stat(0, STAT_TX_INJ_AT_MAX) >=
          bd_model_stat(0, STAT_TX_INJ_CW) - 2, "eight symbols in every injected codeword but the first and last");
    check_counters(0);
  endtask

  // Local and remote fault from a dead A-to-B line
  task automatic test_fault();
    bit up;
    bit lf, rf, deg, cdc;
    int took;
    int held = 0;
    start_short(up);
    if (!up) return;
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    cycles_a(500);
    garble(0, 1);
    garble(1, 1);
    bd_model_stuck(0, 400);
    cycles_a(1000);
    regs_b.link_status(lf, rf, deg, cdc);
    check(lf, "B raises local fault with its line dead");
    regs_a.link_status(lf, rf, deg, cdc);
    check(rf, "A receives remote fault");
    for (int i = 0; i < 200; i++) begin
      @(posedge clk_a);
      if (!a_if.tx_ready) held++;
    end
    check(held == 200, $sformatf("A holds its client bus during remote fault (%0d of 200 cycles)", held));
    wait_link(20000, up, took);
    check(up, "link recovers after the line returns");
    cycles_a(300);
    garble(0, 0);
    garble(1, 0);
    run_traffic(60000);
    finish_both(1, 1);
  endtask

  // Uncorrectable codewords poison their frames
  task automatic test_uncorrectable();
    bit up;
    start_short(up);
    if (!up) return;
    bd_model_damage(0, DMG_RANDOM, 16, 24, 6, 0);
    bd_model_damage(1, DMG_BURST, 16, 40, 9, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(60000);
    bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
    cycles_a(400);
    finish_both(1, 1);
    check(bd_model_stat(0, STAT_RX_BAD_STATUS) > 0, "poisoned frames delivered with poisoned status");
    check_counters(0);
    check_counters(1);
  endtask

  // Corner case: two frames ending in one cycle, both with FCS errors
  task automatic test_fcs_pair();
    bit up;
    start_short(up);
    if (!up) return;
    bd_model_damage(0, DMG_VALID, 2, 2, 1, 0);
    load(driver_a, "min64.pcap", 1);
    load(driver_b, "min64.pcap", 1);
    run_traffic(60000);
    bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    cycles_a(400);
    finish_both(1, 1);
    $display("[%0d] %0d frames with FCS errors, %0d cycles with two FCS-error ends", cycle,
             bd_model_stat(0, STAT_FCS_FRAMES), monitor_b.fcs_pairs);
    check(bd_model_stat(0, STAT_FCS_FRAMES) > 0, "FCS errors created");
    check(monitor_b.fcs_pairs > 0, "two frames with FCS errors ended in one cycle");
  endtask

  // All lanes zero for three codewords in mid-frame
  task automatic test_stuck_zero();
    bit up;
    start_short(up);
    if (!up) return;
    load(driver_a, "jumbo.pcap", 2);
    load(driver_b, "jumbo.pcap", 1);
    cycles_a(300);
    bd_model_stuck(0, 3);
    run_traffic(60000);
    finish_both(1, 1);
    check(bd_model_stat(0, STAT_RX_ERRORS) == 0 && bd_model_stat(0, STAT_CW_UNCORR) >= 3,
          "zeroed codewords found uncorrectable and their frame not delivered OK");
  endtask

  // One clock domain reset alone in mid-traffic, then an access in the first cycle after it
  task automatic test_reset(input bit port_b, input bit core);
    bit up;
    int took;
    logic [31:0] id;
    bd_top_regs regs = port_b ? regs_b : regs_a;
    string name = $sformatf("%s %s reset", port_b ? "B" : "A", core ? "core" : "RX");
    start_short(up);
    if (!up) return;
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    cycles_a(800);
    garble(0, 1);
    garble(1, 1);
    #(period_a / 4.0);
    $display("[%0d] %s asserted", cycle, name);
    if (port_b && core) b_core_n = 1'b0;
    if (port_b && !core) b_rx_n = 1'b0;
    if (!port_b && core) a_core_n = 1'b0;
    if (!port_b && !core) a_rx_n = 1'b0;
    if (core) bd_model_tx_restart(port_b ? 1 : 0);
    cycles_a(40);
    if (port_b) @(posedge clk_b);
    #(period_a / 4.0);
    a_core_n = 1'b1;
    a_rx_n = 1'b1;
    b_core_n = 1'b1;
    b_rx_n = 1'b1;
    $display("[%0d] %s released", cycle, name);

    // Read a register in the first cycle after the synchronizer releases on its second edge
    repeat (2) @(posedge regs.apb.vif.clk);
    regs.apb.read(BD_REG_ID, id);
    check(id == BD_REG_ID_RESET, $sformatf("%s: ID read in the first cycle after reset returns %08h", name, id));
    if (core) regs.lane_cfg(2, 2);
    wait_link(30000, up, took);
    check(up, $sformatf("%s: link back up", name));
    cycles_a(400);
    garble(0, 0);
    garble(1, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(80000);
    finish_both(1, 1);
  endtask

  // Model statistics of a bypass switch and of delivered frames by status
  localparam int STAT_STEP_OLD_LAST = 170;
  localparam int STAT_STEP_NEW_FIRST = 171;
  localparam int STAT_STEP_MARKER = 172;
  localparam int STAT_STEP_OLD_MAX = 173;
  localparam int STAT_STEP_NEW_MAX = 174;
  localparam int STAT_LOST_START = 175;
  localparam int STAT_SWITCH_MARKER = 176;
  localparam int STAT_STEP_WRONG = 177;
  localparam int STAT_SWITCH_PREDICT_LOST = 178;
  localparam int STAT_SWITCH_PREDICT_POISON = 179;
  localparam int STAT_RX_STATUS = 180;
  localparam int STAT_SWITCH_LOST = 188;
  localparam int STAT_SWITCH_POISONED = 189;
  localparam int STAT_FAULT_CUT = 190;
  localparam int STAT_FAULT_CUT_DELIVERED = 191;
  localparam int STAT_FAULT_CUT_ERROR = 192;
  localparam int STAT_STARTS_WHILE_DOWN = 193;
  localparam int STAT_STALE_STARTS = 194;
  localparam int STAT_LAST_END_CW = 195;
  localparam int STAT_LAST_END_LAT = 196;

  // Reset both ports between marker periods. B's first register access after the reset writes the bypass on. With
  // retry the lanes stay dark until both ports are programmed, so that the link comes up with retry on.
  task automatic switch_reset(input int p, input bit retry, input int buffers[8], output bit up);
    int took;
    int period_cycles = int'(real'(1 << p) * 5.44);
    garble(0, 1);
    garble(1, 1);
    if (retry) begin
      u_chan_ab.cut = 1;
      u_chan_ba.cut = 1;
    end
    #(period_a / 4.0);
    a_core_n = 1'b0;
    a_rx_n = 1'b0;
    b_core_n = 1'b0;
    b_rx_n = 1'b0;
    bd_model_tx_restart(0);
    bd_model_tx_restart(1);
    if (retry) begin
      bd_model_rx_reset(0);
      bd_model_rx_reset(1);
      bd_model_retry(0, 1);
      bd_model_retry(1, 1);
    end
    cycles_a(20);
    #(period_a / 4.0);
    a_core_n = 1'b1;
    a_rx_n = 1'b1;
    b_core_n = 1'b1;
    b_rx_n = 1'b1;
    repeat (2) @(posedge regs_b.apb.vif.clk);
    regs_b.apb.write(BD_REG_CTRL, BD_REG_CTRL_RESET | (32'd1 << BD_CTRL_BYPASS_LSB));
    bd_model_bypass(0, 1);
    regs_b.lane_cfg(p, 2);
    regs_a.lane_cfg(p, 2);
    if (retry) begin
      fork
        retry_regs(regs_a, 1, 0, buffers);
        retry_regs(regs_b, 1, 0, buffers);
      join
      u_chan_ab.cut = 0;
      u_chan_ba.cut = 0;
    end
    wait_link(20 * period_cycles + 20000, up, took);
    check(up, $sformatf("link up at marker period %0d with B in bypass from reset", 1 << p));
    if (!up) return;
    cycles_a(period_cycles + 100);
    garble(0, 0);
    garble(1, 0);
    if (retry) wait_session(5000, up);
  endtask

  // DR-04: B's receiver switched into bypass and back in jumbo traffic at every marker period from N = 4 to
  // 2^max_period (8 unless given; periods 9 to 13 take 17,000 to 270,000 cycles each). From the second period on,
  // the period changes through a reset of both ports. With retry off, exactly the frames whose START lies in the
  // beats dropped going into bypass are lost, and the frame open before them ends poisoned. With retry on, every
  // client frame arrives once and in order.
  task automatic test_bypass_switch(input bit retry);
    bit up;
    int max_log2;
    int switches = 0;
    int buffers[8];
    longint status0[6];
    longint lost0;
    longint switch_lost0;
    longint switch_poisoned0;
    longint replays0;
    longint lost_all = 0;
    longint predicted_all = 0;
    string mode = retry ? "retry on" : "retry off";
    if (!$value$plusargs("max_period=%d", max_log2)) max_log2 = 8;
    void'(equal_buffers(128, buffers));
    if (retry) start_link(1, 0, 2, buffers, up);
    else start_short(up);
    if (!up) return;
    watchdog_limit = 4000000;
    for (int p = 2; p <= max_log2; p++) begin
      int period_cycles = int'(real'(1 << p) * 5.44);
      if (p > 2) begin
        switch_reset(p, retry, buffers, up);
        if (!up) return;
      end

      // Switch both ways, each with a jumbo frame in flight when the next marker codeword starts. The observer
      // captures the first marker codeword at B's decoder input after the change, and the model finds it on the
      // line and works out the dropped beats from its stream position.
      for (int step = 0; step < 2; step++) begin
        bit on = p == 2 ? step == 0 : step == 1;
        string what = $sformatf("N = %0d, bypass %s", 1 << p, on ? "on" : "off");
        int poisoned;
        int other_bad = 0;
        int lost;
        longint marker;
        for (int st = 0; st < 6; st++) status0[st] = bd_model_stat(0, STAT_RX_STATUS + st);
        lost0 = bd_model_stat(0, STAT_RX_LOST);
        switch_lost0 = bd_model_stat(0, STAT_SWITCH_LOST);
        switch_poisoned0 = bd_model_stat(0, STAT_SWITCH_POISONED);
        replays0 = bd_model_stat(0, STAT_LINE_REPLAYS);
        load(driver_a, "jumbo.pcap", (period_cycles + 700) / 600 + 1);
        cycles_a(300);

        // Switch once a frame end has shown the old mode, so that the step is measured on both sides
        for (int i = 0; i < 100 && (bd_model_stat(0, STAT_LAST_END_CW) < 0 ||
                                    (bd_model_stat(0, STAT_LAST_END_LAT) <= 24) == on); i++)
          cycles_a(10);
        regs_b.ctrl_bit(BD_CTRL_BYPASS_LSB, on);
        bd_model_bypass(0, on);
        cycles_a(period_cycles + 150);
        run_traffic(200000);
        if (retry) settle(3 * RETRY_TIMEOUT);
        switches++;
        marker = bd_model_stat(0, STAT_SWITCH_MARKER);
        poisoned = int'(bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_POISON)) - status0[BD_ST_POISON]);
        for (int st = 1; st < 6; st++)
          if (st != int'(BD_ST_POISON) && st != int'(BD_ST_RETRY))
            other_bad += int'(bd_model_stat(0, STAT_RX_STATUS + st) - status0[st]);
        lost = int'(bd_model_stat(0, STAT_RX_LOST) - lost0);
        lost_all += lost;
        $display("[%0d] %s: switch at marker codeword %0d, %0d frames predicted lost and %0d poisoned; %0d lost, %0d poisoned, %0d with another bad status, %0d RETRY ends, %0d replayed frames",
                 cycle, what, marker, on ? bd_model_stat(0, STAT_SWITCH_PREDICT_LOST) : 0,
                 on ? bd_model_stat(0, STAT_SWITCH_PREDICT_POISON) : 0, lost, poisoned, other_bad,
                 bd_model_stat(0, STAT_RX_STATUS + int'(BD_ST_RETRY)) - status0[BD_ST_RETRY],
                 bd_model_stat(0, STAT_LINE_REPLAYS) - replays0);
        check(marker >= 0, {what, ": the switch marker codeword found on the line"});
        if (retry) begin
          check(bd_model_stat(0, STAT_ORDER_ERRORS) == 0 && bd_model_stat(0, STAT_CLIENT_MISSING) == 0 &&
                    bd_model_stat(0, STAT_SKIPPED_AT_DROP) == 0,
                $sformatf("%s: every client frame delivered once and in order (%0d missing, %0d out of order)", what,
                          bd_model_stat(0, STAT_CLIENT_MISSING), bd_model_stat(0, STAT_ORDER_ERRORS)));
          check(poisoned == 0 && other_bad == 0, {what, ": every frame cut at the switch ends with RETRY"});
          if (on && bd_model_stat(0, STAT_SWITCH_PREDICT_LOST) + bd_model_stat(0, STAT_SWITCH_PREDICT_POISON) > 0)
            check(bd_model_stat(0, STAT_LINE_REPLAYS) > replays0, {what, ": the frames cut at the switch replayed"});
        end else if (on) begin
          predicted_all += bd_model_stat(0, STAT_SWITCH_PREDICT_LOST);
          check(lost == bd_model_stat(0, STAT_SWITCH_PREDICT_LOST) &&
                    bd_model_stat(0, STAT_SWITCH_LOST) - switch_lost0 == lost,
                $sformatf("%s: exactly the %0d frames whose START lay in the dropped beats lost (%0d lost, %0d of them in the dropped beats)",
                          what, bd_model_stat(0, STAT_SWITCH_PREDICT_LOST), lost,
                          bd_model_stat(0, STAT_SWITCH_LOST) - switch_lost0));
          check(poisoned == bd_model_stat(0, STAT_SWITCH_PREDICT_POISON) &&
                    bd_model_stat(0, STAT_SWITCH_POISONED) - switch_poisoned0 == poisoned && other_bad == 0,
                $sformatf("%s: the frame open before the dropped beats ends poisoned (%0d poisoned, %0d predicted)",
                          what, poisoned, bd_model_stat(0, STAT_SWITCH_PREDICT_POISON)));
        end else begin
          check(lost == 0 && poisoned == 0 && other_bad == 0, {what, ": nothing lost or poisoned over the gap"});
        end

        // Frame ends before the switch marker leave in the old mode and the rest in the new one
        $display("[%0d] %s: last %s frame end in codeword %0d (latency up to %0d), first %s frame end in codeword %0d (latency up to %0d), %0d frame ends in the wrong mode",
                 cycle, what, on ? "FEC" : "bypass", bd_model_stat(0, STAT_STEP_OLD_LAST),
                 bd_model_stat(0, STAT_STEP_OLD_MAX), on ? "bypass" : "FEC", bd_model_stat(0, STAT_STEP_NEW_FIRST),
                 bd_model_stat(0, STAT_STEP_NEW_MAX), bd_model_stat(0, STAT_STEP_WRONG));
        check(marker >= 0 && bd_model_stat(0, STAT_STEP_WRONG) == 0 && bd_model_stat(0, STAT_STEP_OLD_LAST) >= 0 &&
                  bd_model_stat(0, STAT_STEP_OLD_LAST) < marker && bd_model_stat(0, STAT_STEP_NEW_FIRST) >= marker,
              $sformatf("%s: latency steps at marker codeword %0d, by %0d cycles", what, marker,
                        bd_model_stat(0, STAT_STEP_NEW_MAX) - bd_model_stat(0, STAT_STEP_OLD_MAX)));
      end
    end
    if (retry) begin
      finish_retry(1, 0, 1);
    end else begin
      finish_both(1, 0);
      $display("[%0d] bypass switched %0d times, %0d frames lost at the switches, %0d predicted", cycle, switches,
               lost_all, predicted_all);
      check(lost_all == predicted_all && bd_model_stat(0, STAT_SWITCH_LOST) == lost_all,
            "every frame lost at the switches had its START in dropped beats");
    end
  endtask

  // DR-11: 15 errors in every codeword, markers included
  task automatic test_markers_15();
    bit up;
    logic [31:0] irq;
    bit [7:0] lock, prbs_lock;
    bit align, skew_err;
    int skew;
    start_short(up);
    if (!up) return;
    regs_b.irq_clear(32'hFFFF_FFFF);
    bd_model_damage(0, DMG_RANDOM, 15, 15, 1, 0);
    load(driver_a, "mixed.pcap", 1);
    load(driver_b, "mixed.pcap", 1);
    run_traffic(60000);
    bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    cycles_a(400);
    regs_b.irq_status(irq);
    regs_b.lane_status(lock, align, skew_err, skew, prbs_lock);
    check(!irq[BD_IRQ_STATUS_LOCK_LOST_LSB] && align, "B kept lock with 15 errors in every codeword");
    finish_both(1, 1);
    check_counters(0);
  endtask

  // DR-13: time stamps over every codeword phase
  task automatic test_timestamps();
    bit up;
    start_short(up);
    if (!up) return;
    void'(driver_a.add_pcap({CASES, "/mixed.pcap"}, 1, 7));
    foreach (driver_a.frames[i]) begin
      driver_a.frames[i].ts_req = 1;
      driver_a.frames[i].tag = i;
    end
    driver_a.idle_percent = 30;
    run_traffic(60000);
    finish_both(1, 0);
    $display("[%0d] RX stamps %0d, spread %0d cycles; TX stamps %0d, spread %0d cycles", cycle,
             bd_model_stat(0, STAT_STAMP_RX_COUNT), bd_model_stat(0, STAT_STAMP_RX_SPREAD),
             bd_model_stat(0, STAT_STAMP_TX_COUNT), bd_model_stat(0, STAT_STAMP_TX_SPREAD));
    check(bd_model_stat(0, STAT_STAMP_RX_COUNT) >= 25, "RX stamps over at least 25 frames");
    check(bd_model_stat(0, STAT_STAMP_TX_COUNT) >= 25, "TX stamps over at least 25 frames");
    measured("RX stamp error against the lane arrival cycle", real'(bd_model_stat(0, STAT_STAMP_RX_SPREAD)), 0.0, 1,
             "cycles");
    measured("TX stamp error against the lane departure cycle", real'(bd_model_stat(0, STAT_STAMP_TX_SPREAD)), 0.0, 1,
             "cycles");
  endtask

  task automatic run_test(input string name);
    case (name)
      "rx_latency": test_rx_latency();
      "bypass_latency": test_bypass_latency();
      "throughput_64": test_throughput("min64.pcap", 300);
      "throughput_jumbo": test_throughput("jumbo.pcap", 320);
      "throughput_mixed": test_throughput("mixed.pcap", 40);
      "tx_latency": test_tx_latency();
      "bringup": test_bringup();
      "ppm": test_ppm(8);
      "marker_max_skew": test_marker_max_skew();
      "skew_over": test_skew_over();
      "prbs": test_prbs();
      "inject": test_inject();
      "fault": test_fault();
      "uncorrectable": test_uncorrectable();
      "fcs_pair": test_fcs_pair();
      "stuck_zero": test_stuck_zero();
      "reset_core_a": test_reset(0, 1);
      "reset_rx_a": test_reset(0, 0);
      "reset_core_b": test_reset(1, 1);
      "reset_rx_b": test_reset(1, 0);
      "bypass_switch": test_bypass_switch(0);
      "bypass_switch_retry": test_bypass_switch(1);
      "markers_15": test_markers_15();
      "timestamps": test_timestamps();
      "timestamps_incr": test_timestamps_incr();
      default: check(0, {"known test name ", name});
    endcase
  endtask
