// Two-port testbench
`timescale 1ps / 1fs

module bd_top_tb;
  import bd_top_pkg::*;

  localparam real CORE_PERIOD = 2353.0;

  real period_a = CORE_PERIOD;
  real period_b = CORE_PERIOD;
  logic clk_a;
  logic clk_b;
  logic a_core_n;
  logic a_rx_n;
  logic b_core_n;
  logic b_rx_n;
  wire [999:0] a_lane_tx;
  wire [999:0] b_lane_tx;
  wire [999:0] a_lane_rx;
  wire [999:0] b_lane_rx;

  bd_top_if a_if (clk_a);
  bd_top_if b_if (clk_b);

  assign a_if.rst_n = a_core_n;
  assign b_if.rst_n = b_core_n;

  // Ports
  bd_port u_port_a (
      .clk_core(clk_a),
      .rst_core_n(a_core_n),
      .clk_rx(clk_b),
      .rst_rx_n(a_rx_n),
      .lane_tx(a_lane_tx),
      .lane_rx(a_lane_rx),
      .tx_valid(a_if.tx_valid),
      .tx_ready(a_if.tx_ready),
      .tx_data(a_if.tx_data),
      .tx_sop(a_if.tx_sop),
      .tx_eop(a_if.tx_eop),
      .tx_err(a_if.tx_err),
      .tx_empty(a_if.tx_empty),
      .tx_class(a_if.tx_class),
      .tx_ts_req(a_if.tx_ts_req),
      .tx_ts_tag(a_if.tx_ts_tag),
      .tx_credit_ok(a_if.tx_credit_ok),
      .rx_valid(a_if.rx_valid),
      .rx_data(a_if.rx_data),
      .rx_sop(a_if.rx_sop),
      .rx_eop(a_if.rx_eop),
      .rx_empty(a_if.rx_empty),
      .rx_class(a_if.rx_class),
      .rx_status(a_if.rx_status),
      .rx_ts_valid(a_if.rx_ts_valid),
      .rx_ts_seg(a_if.rx_ts_seg),
      .rx_ts_time(a_if.rx_ts_time),
      .rx_ts_replay(a_if.rx_ts_replay),
      .txts_valid(a_if.txts_valid),
      .txts_tag(a_if.txts_tag),
      .txts_time(a_if.txts_time),
      .txts_replay(a_if.txts_replay),
      .cr_release_valid(a_if.cr_release_valid),
      .cr_release_class(a_if.cr_release_class),
      .cr_release_units(a_if.cr_release_units),
      .cr_drained(a_if.cr_drained),
      .psel(a_if.psel),
      .penable(a_if.penable),
      .pwrite(a_if.pwrite),
      .paddr(a_if.paddr),
      .pwdata(a_if.pwdata),
      .pstrb(a_if.pstrb),
      .pprot(a_if.pprot),
      .prdata(a_if.prdata),
      .pready(a_if.pready),
      .pslverr(a_if.pslverr),
      .irq(a_if.irq)
  );

  bd_port u_port_b (
      .clk_core(clk_b),
      .rst_core_n(b_core_n),
      .clk_rx(clk_a),
      .rst_rx_n(b_rx_n),
      .lane_tx(b_lane_tx),
      .lane_rx(b_lane_rx),
      .tx_valid(b_if.tx_valid),
      .tx_ready(b_if.tx_ready),
      .tx_data(b_if.tx_data),
      .tx_sop(b_if.tx_sop),
      .tx_eop(b_if.tx_eop),
      .tx_err(b_if.tx_err),
      .tx_empty(b_if.tx_empty),
      .tx_class(b_if.tx_class),
      .tx_ts_req(b_if.tx_ts_req),
      .tx_ts_tag(b_if.tx_ts_tag),
      .tx_credit_ok(b_if.tx_credit_ok),
      .rx_valid(b_if.rx_valid),
      .rx_data(b_if.rx_data),
      .rx_sop(b_if.rx_sop),
      .rx_eop(b_if.rx_eop),
      .rx_empty(b_if.rx_empty),
      .rx_class(b_if.rx_class),
      .rx_status(b_if.rx_status),
      .rx_ts_valid(b_if.rx_ts_valid),
      .rx_ts_seg(b_if.rx_ts_seg),
      .rx_ts_time(b_if.rx_ts_time),
      .rx_ts_replay(b_if.rx_ts_replay),
      .txts_valid(b_if.txts_valid),
      .txts_tag(b_if.txts_tag),
      .txts_time(b_if.txts_time),
      .txts_replay(b_if.txts_replay),
      .cr_release_valid(b_if.cr_release_valid),
      .cr_release_class(b_if.cr_release_class),
      .cr_release_units(b_if.cr_release_units),
      .cr_drained(b_if.cr_drained),
      .psel(b_if.psel),
      .penable(b_if.penable),
      .pwrite(b_if.pwrite),
      .paddr(b_if.paddr),
      .pwdata(b_if.pwdata),
      .pstrb(b_if.pstrb),
      .pprot(b_if.pprot),
      .prdata(b_if.prdata),
      .pready(b_if.pready),
      .pslverr(b_if.pslverr),
      .irq(b_if.irq)
  );

  // Lanes, A to B on A's clock and B to A on B's clock
  bd_top_channel #(.DIR(0)) u_chan_ab (
      .clk(clk_a),
      .lane_in(a_lane_tx),
      .lane_out(b_lane_rx)
  );

  bd_top_channel #(.DIR(1)) u_chan_ba (
      .clk(clk_b),
      .lane_in(b_lane_tx),
      .lane_out(a_lane_rx)
  );

  // Clocks, B offset by +ppm
  initial begin
    int ppm;
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
    period_b = CORE_PERIOD * (1.0 + real'(ppm) * 1.0e-6);
    clk_a = 1'b0;
    forever #(period_a / 2.0) clk_a = ~clk_a;
  end

  initial begin
    clk_b = 1'b0;
    #1;
    forever #(period_b / 2.0) clk_b = ~clk_b;
  end

  bd_top_driver driver_a;
  bd_top_driver driver_b;
  bd_top_monitor monitor_a;
  bd_top_monitor monitor_b;
  bd_top_apb apb_a;
  bd_top_apb apb_b;
  bd_top_regs regs_a;
  bd_top_regs regs_b;
  bd_top_time time_a;
  bd_top_time time_b;

  string test_name;
  string out_dir;
  string make_target;
  string test_options;
  int seed;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint watchdog_limit = 0;
  bit expect_codewords = 1;

  // Checks and measured figures
  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else failed++;
    $display("[%0d] check %s: %s", cycle, ok ? "PASS" : "FAIL", what);
  endfunction

  function automatic void measured(input string what, input real value, input real limit, input bit at_most,
                                   input string unit);
    bit ok = at_most ? value <= limit : value >= limit;
    $display("[%0d] measured %s = %0.3f %s (specification %s %0.3f %s, %s) by %s", cycle, what, value, unit,
             at_most ? "at most" : "at least", limit, unit, ok ? "met" : "MISSED", make_target);
    if (ok) passed++;
    else failed++;
  endfunction

  always @(posedge clk_a) begin
    cycle <= cycle + 1;
    if (watchdog_limit > 0 && cycle > watchdog_limit) begin
      $display("[%0d] watchdog: test %s ran past %0d cycles", cycle, test_name, watchdog_limit);
      failed++;
      finish_test();
    end
    if (cycle % 20000 == 0 && cycle > 0)
      $display("[%0d] progress: A sent %0d received %0d, B sent %0d received %0d", cycle, driver_a.frames_sent,
               monitor_a.frames, driver_b.frames_sent, monitor_b.frames);
  end

  task automatic cycles_a(input int n);
    repeat (n) @(posedge clk_a);
  endtask

  // Move reset inputs a quarter cycle after the edge, away from the sampling of the client bus
  task automatic reset_all();
    #(period_a / 4.0);
    a_core_n = 1'b0;
    a_rx_n = 1'b0;
    b_core_n = 1'b0;
    b_rx_n = 1'b0;
    cycles_a(20);
    #(period_a / 4.0);
    a_core_n = 1'b1;
    a_rx_n = 1'b1;
    b_core_n = 1'b1;
    b_rx_n = 1'b1;
    cycles_a(10);
  endtask

  // Wait for alignment and no faults on both ports
  task automatic wait_link(input int timeout, output bit up, output int took);
    bit [7:0] lock, prbs_lock;
    bit align_a, align_b, skew_err;
    bit lf_a, rf_a, lf_b, rf_b, deg, cdc;
    int skew;
    longint start = cycle;
    up = 0;
    while (!up && cycle - start < timeout) begin
      cycles_a(50);
      regs_a.lane_status(lock, align_a, skew_err, skew, prbs_lock);
      regs_b.lane_status(lock, align_b, skew_err, skew, prbs_lock);
      regs_a.link_status(lf_a, rf_a, deg, cdc);
      regs_b.link_status(lf_b, rf_b, deg, cdc);
      up = align_a && align_b && !lf_a && !rf_a && !lf_b && !rf_b;
    end
    took = int'(cycle - start);
    $display("[%0d] link %s after %0d cycles (align A %0d B %0d, local fault A %0d B %0d, remote fault A %0d B %0d)",
             cycle, up ? "up" : "DOWN", took, align_a, align_b, lf_a, lf_b, rf_a, rf_b);
  endtask

  // Reset, program both ports and bring the link up
  task automatic bring_up(input int period_log2, input int lock_good, input int timeout, output bit up);
    int took;
    reset_all();
    regs_a.lane_cfg(period_log2, lock_good);
    regs_b.lane_cfg(period_log2, lock_good);
    wait_link(timeout, up, took);
    check(up, "link up on both ports");

    // Wait one marker period, because a receiver descrambles nothing before its first marker after lock
    if (up) cycles_a(int'(real'(1 << period_log2) * 5.44) + 100);
  endtask

  // Wait until both clients have sent everything, then let the line drain
  task automatic run_traffic(input int timeout);
    longint start = cycle;
    while ((driver_a.pending() > 0 || driver_b.pending() > 0) && cycle - start < timeout) cycles_a(100);
    check(driver_a.pending() == 0 && driver_b.pending() == 0,
          $sformatf("clients sent all frames (A %0d left, B %0d left)", driver_a.pending(), driver_b.pending()));
    cycles_a(400);
  endtask

  // Model, scoreboard and client rule checks for one direction
  task automatic check_direction(input int dir, input bit expect_traffic);
    bd_top_driver driver = dir == 0 ? driver_a : driver_b;
    bd_top_monitor monitor = dir == 0 ? monitor_b : monitor_a;
    string name = dir == 0 ? "A to B" : "B to A";
    $display("[%0d] %s: client frames %0d, line frames %0d, delivered %0d (OK %0d, expected bad status %0d, lost %0d)",
             cycle, name, bd_model_stat(dir, STAT_CLIENT_FRAMES), bd_model_stat(dir, STAT_LINE_FRAMES),
             monitor.frames, bd_model_stat(dir, STAT_RX_OK), bd_model_stat(dir, STAT_RX_BAD_STATUS),
             bd_model_stat(dir, STAT_RX_LOST));
    check(bd_model_stat(dir, STAT_SYNCED) != 0, {name, ": model found the codeword boundary"});
    check(bd_model_stat(dir, STAT_TX_ERRORS) == 0,
          $sformatf("%s: line frames and format match the client frames (%0d errors)", name,
                    bd_model_stat(dir, STAT_TX_ERRORS)));
    check(bd_model_stat(dir, STAT_RX_ERRORS) == 0,
          $sformatf("%s: delivered frames match the model (%0d errors)", name, bd_model_stat(dir, STAT_RX_ERRORS)));
    check(bd_model_missing(dir) == 0,
          $sformatf("%s: no undamaged frame missing (%0d)", name, bd_model_missing(dir)));
    if (expect_traffic)
      check(bd_model_stat(dir, STAT_RX_OK) > 0, $sformatf("%s: frames delivered OK", name));
    check(monitor.rule_errors == 0, $sformatf("%s: RX bus rules (%0d cycles over two sop or eop)", name,
                                              monitor.rule_errors));
    check(driver.ready_in_reset == 0, $sformatf("%s: tx_ready low in reset (%0d)", name, driver.ready_in_reset));
  endtask

  // Reed-Solomon reference verdicts
  task automatic check_observer();
    int checked, sent, mismatches;
    mismatches = bd_obs_finish(300, checked, sent);
    $display("[%0d] rs check: %0d codewords sent, %0d checked, %0d mismatches, %0d unpaired, %0d partial", cycle,
             sent, checked, mismatches, obs_unpaired[0] + obs_unpaired[1], obs_partial[0] + obs_partial[1]);
    if (expect_codewords) check(sent > 0, "decoded codewords reached the reedsolo check");
    check(mismatches == 0 && checked == sent, "decoder verdicts agree with reedsolo");
    check((obs_unpaired[0] + obs_unpaired[1]) * 20 <= sent, "observer realigned at most one codeword in twenty");
  endtask

  // Decoder counters of the receiving port against the model
  task automatic check_counters(input int dir);
    bd_top_regs regs = dir == 0 ? regs_b : regs_a;
    longint corr, uncorr, sym, lane;
    regs.rx_count(BD_RXCNT_CORR_CW, corr);
    regs.rx_count(BD_RXCNT_UNCORR_CW, uncorr);
    regs.rx_count(BD_RXCNT_CORR_SYM, sym);
    check(corr == bd_model_stat(dir, STAT_CW_CORRECTED),
          $sformatf("corrected codewords %0d, model %0d", corr, bd_model_stat(dir, STAT_CW_CORRECTED)));
    check(uncorr == bd_model_stat(dir, STAT_CW_UNCORR),
          $sformatf("uncorrectable codewords %0d, model %0d", uncorr, bd_model_stat(dir, STAT_CW_UNCORR)));
    check(sym == bd_model_stat(dir, STAT_SYM_CORRECTED),
          $sformatf("corrected symbols %0d, model %0d", sym, bd_model_stat(dir, STAT_SYM_CORRECTED)));
    for (int l = 0; l < 8; l++) begin
      regs.rx_count(BD_RXCNT_LANE_SYM + l, lane);
      check(lane == bd_model_stat(dir, STAT_LANE_SYM + l),
            $sformatf("lane %0d symbol errors %0d, model %0d", l, lane, bd_model_stat(dir, STAT_LANE_SYM + l)));
    end
  endtask

  // RX latency by error class
  task automatic report_latency(input int dir, input int limit, input string what, input int spread_limit = 0);
    string names[3] = '{"0 errors", "1 to 15 errors", "uncorrectable"};
    for (int b = 0; b < 3; b++)
      $display("[%0d] %s latency, %s: %0d codewords, min %0d, max %0d cycles", cycle, what, names[b],
               bd_model_stat(dir, STAT_LAT_BUCKET + 3 * b), bd_model_stat(dir, STAT_LAT_BUCKET + 3 * b + 1),
               bd_model_stat(dir, STAT_LAT_BUCKET + 3 * b + 2));
    check(bd_model_stat(dir, STAT_LAT_COUNT) > 0, {what, " latency measured"});
    measured({what, " latency, last codeword bit at lanes to last data byte"}, real'(bd_model_stat(dir, STAT_LAT_MAX)),
             real'(limit), 1, "cycles");
    measured({what, " latency spread for one codeword phase and byte position"},
             real'(bd_model_stat(dir, STAT_LAT_SPREAD)), real'(spread_limit), 1, "cycles");
  endtask

  task automatic report_tx_latency(input int dir);
    $display("[%0d] TX latency %s: %0d frames, min %0d, max %0d cycles", cycle, dir == 0 ? "A" : "B",
             bd_model_stat(dir, STAT_TX_LAT_COUNT), bd_model_stat(dir, STAT_TX_LAT_MIN),
             bd_model_stat(dir, STAT_TX_LAT_MAX));
  endtask

  function automatic void write_pcap(input int dir);
    string path = $sformatf("%s/%s_%s.pcap", out_dir, test_name, dir == 0 ? "b" : "a");
    int fd;
    void'(bd_model_pcap_write(dir, path));
    fd = $fopen({path, ".expect"}, "w");
    $fclose(fd);
  endfunction

  // Record the OK frame counts for the tshark check
  function automatic void close_pcap();
    int fd;
    bd_model_pcap_close();
    for (int dir = 0; dir < 2; dir++) begin
      fd = $fopen($sformatf("%s/%s_%s.pcap.expect", out_dir, test_name, dir == 0 ? "b" : "a"), "w");
      $fdisplay(fd, "%0d", bd_model_stat(dir, STAT_RX_OK));
      $fclose(fd);
    end
  endfunction

  // Arm the model's exact rate count on both TX lines over whole marker periods within a window
  int rate_markers;

  task automatic rate_arm(input int period_log2, input int window);
    rate_markers = int'(real'(window) / (5.44 * real'(1 << period_log2)));
    if (rate_markers < 1) rate_markers = 1;
    bd_model_rate(0, rate_markers);
    bd_model_rate(1, rate_markers);
    $display("[%0d] counting whole frames over %0d marker periods of %0d codewords", cycle, rate_markers,
             1 << period_log2);
  endtask

  // The window runs from the first START after a marker codeword to the first START after the last marker at which
  // no more marker debt is owed than at the start. Frames cost their length plus 20 bytes, and the model corrects
  // for the deficit idle count at both ends. Debt paid in the window for markers before it shortened the window,
  // so those words are added back, and the rate is exact.
  task automatic report_line_rate(input int dir, input string what);
    longint words = bd_model_stat(dir, STAT_RATE_WORDS) + bd_model_stat(dir, STAT_RATE_DEBT);
    longint bytes = bd_model_stat(dir, STAT_RATE_BYTES) + bd_model_stat(dir, STAT_RATE_DIC);
    real rate;
    check(bd_model_stat(dir, STAT_RATE_DONE) != 0,
          $sformatf("%s: rate window closed on a marker codeword with the marker debt paid (%0d words owed)", what,
                    bd_model_stat(dir, STAT_OWED)));
    if (words <= 0) return;
    rate = real'(bytes) * 400.0 / (8.0 * real'(words));
    $display("[%0d] %s: %0d frames, %0d MAC bytes in %0d line words over %0d marker periods (%0d words of earlier debt added), %0d bytes short of the line, %0.6f Gb/s",
             cycle, what, bd_model_stat(dir, STAT_RATE_FRAMES), bytes, words, rate_markers,
             bd_model_stat(dir, STAT_RATE_DEBT), 8 * words - bytes, rate);
    measured({what, " MAC rate over whole marker periods"}, rate, 400.0, 0, "Gb/s");
  endtask

  task automatic rate_wait_report(input int period_log2);
    longint start = cycle;
    longint limit = longint'(real'(rate_markers + 4) * 5.44 * real'(1 << period_log2)) + 1000;
    while ((bd_model_stat(0, STAT_RATE_DONE) == 0 || bd_model_stat(1, STAT_RATE_DONE) == 0) && cycle - start < limit)
      cycles_a(100);
    report_line_rate(0, "A TX line");
    report_line_rate(1, "B TX line");
  endtask

  // Take the line delay of both ways from +delay, in cycles
  function automatic void channel_delay_option();
    int cycles;
    if (!$value$plusargs("delay=%d", cycles)) return;
    u_chan_ab.set_delay(cycles);
    u_chan_ba.set_delay(cycles);
    $display("[%0d] line delay %0d cycles each way", cycle, cycles);
  endfunction

  task automatic finish_test();
    close_pcap();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

`include "bd_top_tests.svh"
`include "bd_top_tests_retry.svh"
`include "bd_top_tests_sched.svh"
`include "bd_top_tests_time.svh"
`include "bd_top_tests_reset.svh"
`include "bd_top_tests_txlat.svh"
`include "bd_top_tests_faults.svh"
`include "bd_top_tests_drop.svh"
`include "bd_top_tests_cut.svh"
`include "bd_top_tests_link.svh"
`include "bd_top_tests_rate.svh"

  initial begin
    int port;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rx_latency";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("target=%s", make_target)) make_target = "test-top";
    if (!$value$plusargs("test_options=%s", test_options)) test_options = test_name;
    make_target = $sformatf("make %s TEST=%s", make_target, test_options);
    watchdog_limit = 200000;

    // Start with the resets released so that asserting them gives every flop a reset edge
    a_core_n = 1'b1;
    a_rx_n = 1'b1;
    b_core_n = 1'b1;
    b_rx_n = 1'b1;
    a_if.tx_valid = 1'b0;
    b_if.tx_valid = 1'b0;
    a_if.psel = 1'b0;
    b_if.psel = 1'b0;
    a_if.penable = 1'b0;
    b_if.penable = 1'b0;
    a_if.cr_release_valid = 1'b0;
    b_if.cr_release_valid = 1'b0;
    a_if.cr_release_class = '0;
    b_if.cr_release_class = '0;
    a_if.cr_release_units = '0;
    b_if.cr_release_units = '0;
    a_if.cr_drained = 8'hFF;
    b_if.cr_drained = 8'hFF;
    void'($urandom(seed));
    bd_model_init(seed);
    channel_delay_option();

    // Connect to the reedsolo server
    if ($value$plusargs("rs_port=%d", port)) begin
      if (bd_obs_open(port) != 0) $display("rs check: cannot connect to port %0d", port);
    end else begin
      $display("rs check: no +rs_port given, the check cannot run");
    end

    driver_a = new(a_if, 0);
    driver_b = new(b_if, 1);
    monitor_a = new(a_if, 1);
    monitor_b = new(b_if, 0);
    apb_a = new(a_if);
    apb_b = new(b_if);
    regs_a = new(apb_a);
    regs_b = new(apb_b);
    time_a = new(a_if, 0);
    time_b = new(b_if, 1);
    write_pcap(0);
    write_pcap(1);

    fork
      driver_a.run();
      driver_b.run();
      monitor_a.run();
      monitor_b.run();
      time_a.run();
      time_b.run();
    join_none

    $display("[0] test %s, seed %0d, B clock %0.4f ps against A %0.4f ps", test_name, seed, period_b, period_a);
    bd_model_clocks(0, longint'(period_a * 1000.0), longint'(period_b * 1000.0));
    bd_model_clocks(1, longint'(period_b * 1000.0), longint'(period_a * 1000.0));
    if (retry_test_known(test_name)) run_retry_test(test_name);
    else if (sched_test_known(test_name)) run_sched_test(test_name);
    else if (reset_test_known(test_name)) run_reset_test(test_name);
    else if (txlat_test_known(test_name)) run_txlat_test(test_name);
    else if (fault_test_known(test_name)) run_fault_test(test_name);
    else if (drop_test_known(test_name)) run_drop_test(test_name);
    else if (time_test_known(test_name)) run_time_test(test_name);
    else if (cut_test_known(test_name)) run_cut_test(test_name);
    else if (link_test_known(test_name)) run_link_test(test_name);
    else if (rate_test_known(test_name)) run_rate_test(test_name);
    else run_test(test_name);
    check(apb_a.errors == 0 && apb_b.errors == 0,
          $sformatf("register accesses completed (%0d errors)", apb_a.errors + apb_b.errors));
    check_observer();
    finish_test();
  end
endmodule
