// Clock crossing testbench

`timescale 1ps / 1fs

module tb_cdc;

  localparam int STAT_W = 12;
  localparam int HOLD_LSB = 2;
  localparam int HOLD_W = 8;
  localparam int CNT_N = 3;
  localparam int EV_W = 8;
  localparam int CFG_W = 8;
  localparam int WATCHDOG = 400000;
  localparam bit [CFG_W-1:0] CFG_RESET = 8'h5A;

  // Clocks with adjustable periods
  bit clk_rx = 0;
  bit clk_core = 0;
  realtime rx_period = 2353.0;
  realtime core_period = 2353.0;
  always begin
    #(rx_period / 2.0) clk_rx = ~clk_rx;
  end
  initial begin
    #(617.0);
    forever #(core_period / 2.0) clk_core = ~clk_core;
  end

  bit rst_rx_n = 0;
  bit rst_core_n = 0;

  // DUT signals
  logic [1023:0] rx_words;
  logic [15:0] rx_ctrl;
  logic [3:0] rx_poison;
  logic rx_valid;
  logic rx_first;
  logic rx_byp;
  logic rx_idle;
  logic [11:0] rx_age;
  logic rx_local;
  logic rx_remote;
  logic snoop_valid;
  logic [47:0] snoop_msg;
  logic uncorr;
  logic byp_valid;
  logic byp_bad;
  logic [STAT_W-1:0] rx_status;
  logic [CNT_N*EV_W-1:0] rx_events;
  wire [CFG_W-1:0] cfg_rx;
  logic [CFG_W-1:0] cfg_core;
  wire [1023:0] c_words;
  wire [15:0] c_ctrl;
  wire [3:0] c_poison;
  wire c_valid;
  wire c_first;
  wire c_byp;
  wire [11:0] c_age;
  wire c_verdict_valid;
  wire c_verdict_bad;
  wire c_nack_valid;
  wire [47:0] c_nack_msg;
  wire c_uncorr;
  wire [STAT_W-1:0] c_status;
  wire c_local;
  wire c_remote;
  wire c_link_up;
  wire [CNT_N*32-1:0] c_rxcnt;
  wire c_rxcnt_fresh;
  wire c_ovf;
  wire c_unf;
  wire c_msg_ovf;
  wire c_ev_delete;
  wire c_ev_insert;

  bd_cdc #(
      .STAT_W   (STAT_W),
      .HOLD_LSB (HOLD_LSB),
      .HOLD_W   (HOLD_W),
      .CNT_N    (CNT_N),
      .CNT_EV_W (EV_W),
      .CFG_W    (CFG_W),
      .CFG_RESET(CFG_RESET)
  ) dut (
      .clk_rx                (clk_rx),
      .rst_rx_n              (rst_rx_n),
      .bd_pcs_rx_words       (rx_words),
      .bd_pcs_rx_ctrl        (rx_ctrl),
      .bd_pcs_rx_poison      (rx_poison),
      .bd_pcs_rx_valid       (rx_valid),
      .bd_pcs_rx_first       (rx_first),
      .bd_pcs_rx_byp         (rx_byp),
      .bd_pcs_rx_idle        (rx_idle),
      .bd_pcs_rx_age         (rx_age),
      .bd_pcs_rx_local_fault (rx_local),
      .bd_pcs_rx_remote_fault(rx_remote),
      .bd_pcs_snoop_valid    (snoop_valid),
      .bd_pcs_snoop_msg      (snoop_msg),
      .bd_fcor_uncorr        (uncorr),
      .bd_fcor_byp_valid     (byp_valid),
      .bd_fcor_byp_bad       (byp_bad),
      .rx_status             (rx_status),
      .rx_events             (rx_events),
      .bd_cdc_cfg_rx         (cfg_rx),
      .clk_core              (clk_core),
      .rst_core_n            (rst_core_n),
      .cfg_rx_core           (cfg_core),
      .bd_cdc_words          (c_words),
      .bd_cdc_ctrl           (c_ctrl),
      .bd_cdc_poison         (c_poison),
      .bd_cdc_valid          (c_valid),
      .bd_cdc_first          (c_first),
      .bd_cdc_byp            (c_byp),
      .bd_cdc_age            (c_age),
      .bd_cdc_verdict_valid  (c_verdict_valid),
      .bd_cdc_verdict_bad    (c_verdict_bad),
      .bd_cdc_nack_valid     (c_nack_valid),
      .bd_cdc_nack_msg       (c_nack_msg),
      .bd_cdc_uncorr         (c_uncorr),
      .bd_cdc_status         (c_status),
      .bd_cdc_local_fault    (c_local),
      .bd_cdc_remote_fault   (c_remote),
      .bd_cdc_link_up        (c_link_up),
      .bd_cdc_rxcnt          (c_rxcnt),
      .bd_cdc_rxcnt_fresh    (c_rxcnt_fresh),
      .bd_cdc_ovf            (c_ovf),
      .bd_cdc_unf            (c_unf),
      .bd_cdc_msg_ovf        (c_msg_ovf),
      .bd_cdc_ev_delete      (c_ev_delete),
      .bd_cdc_ev_insert      (c_ev_insert)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int core_cyc = 0;
  int rx_cyc = 0;
  string phase_name = "start";

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL %s at %0t: %s", phase_name, $realtime, what);
    end
  endtask

  // Reset bookkeeping: the crossing drops what is offered in the first three RX cycles
  // after a reset ends and takes everything from the seventh
  localparam int DROP_CYCLES = 3;
  localparam int TAKE_CYCLES = 7;
  realtime release_at = 0;
  bit out_in_frame = 0;
  int err_expected = 0;
  int phase_resets = 0;

  always @(posedge rst_rx_n) release_at = $realtime;
  always @(posedge rst_core_n) release_at = $realtime;

  // An output seen at a core edge left the crossing at the edge before, so judge it
  // by the reset release known then
  realtime release_before = 0;
  always @(posedge clk_core) release_before <= release_at;

  // Phase controls
  bit traffic = 0;
  bit stopping = 0;
  int duty_mode = 0;  // 0 fcor pattern, 1 every cycle
  int idle_rich = 0;
  bit hole = 0;
  bit expect_clean = 1;

  // Word stream
  typedef struct {
    bit [63:0] w;
    bit c;
  } word_t;
  word_t stream[$];

  task automatic make_frame();
    int len = $urandom_range(4, idle_rich ? 12 : 120);
    int gap = idle_rich ? $urandom_range(10, 60) : ($urandom_range(0, 5) == 0 ? $urandom_range(16, 40) : $urandom_range(0, 2));
    word_t x;
    x.c = 1;
    x.w = {$urandom, 24'($urandom), 8'h02};
    stream.push_back(x);
    for (int i = 0; i < len; i++) begin
      x.c = 0;
      x.w = {$urandom, $urandom};
      stream.push_back(x);
    end
    x.c = 1;
    case ($urandom_range(0, 9))
      0: x.w = 64'h3;
      1: x.w = 64'h4;
      default: x.w = {$urandom, 24'($urandom), 8'h08 + 8'($urandom_range(0, 7))};
    endcase
    stream.push_back(x);
    for (int i = 0; i < gap; i++) begin
      x.c = 1;
      x.w = 64'h1;
      stream.push_back(x);
    end
  endtask

  // Expected beats
  typedef struct {
    bit [1023:0] words;
    bit [15:0] ctrl;
    bit [3:0] poison;
    bit first;
    bit byp;
    bit [11:0] age;
    realtime t_in;
    bit idle;
    bit frame_before;
  } beat_t;
  beat_t exp_q[$];
  bit model_in_frame = 0;
  int sent = 0;
  int beat_count = 0;
  int sched = 0;

  always @(posedge clk_rx) begin
    rx_cyc <= rx_cyc + 1;
    if (rx_valid) begin
      beat_t b;
      b.words = rx_words;
      b.ctrl = rx_ctrl;
      b.poison = rx_poison;
      b.first = rx_first;
      b.byp = rx_byp;
      b.age = rx_age;
      b.t_in = $realtime;
      b.idle = (rx_ctrl == 16'hFFFF) && rx_poison == 0 && !rx_first && !rx_byp;
      for (int w = 0; w < 16; w++) if (rx_words[64*w+:64] != 64'h1) b.idle = 0;
      b.frame_before = model_in_frame;
      for (int w = 0; w < 16; w++) begin
        if (rx_ctrl[w]) begin
          if (rx_words[64*w+:4] == 2) model_in_frame = 1;
          else if (rx_words[64*w+:4] == 3 || rx_words[64*w+:4] == 4 || rx_words[64*w+3]) model_in_frame = 0;
        end
      end
      exp_q.push_back(b);
      sent++;
    end

    // Drive the next beat, a fresh one in the first cycle after reset too
    begin
      bit go;
      sched = (sched + 1) % 136;
      go = traffic && (duty_mode == 1 || (sched * 11) % 136 >= 11) && !hole;
      rx_valid <= go;
      if (go) begin
        for (int w = 0; w < 16; w++) begin
          while (stream.size() == 0) begin
            if (stopping) begin
              word_t idle;
              idle.w = 64'h1;
              idle.c = 1;
              stream.push_back(idle);
            end else make_frame();
          end
          rx_words[64*w+:64] <= stream[0].w;
          rx_ctrl[w] <= stream[0].c;
          void'(stream.pop_front());
        end
        rx_poison <= ($urandom_range(0, 29) == 0) ? 4'($urandom) : 4'd0;
        rx_first <= (beat_count % 5) == 0;
        rx_byp <= idle_rich ? 1'b0 : 1'($urandom);
        rx_age <= 12'(beat_count);
        beat_count++;
      end
    end
  end

  // Check the core side beats
  bit synced = 0;
  bit gap_ok = 0;
  int got = 0;
  int err_beats = 0;
  int err_plain = 0;
  int deletes_seen = 0;
  int deletes_dut = 0;
  int skipped = 0;
  realtime lat_min = 1e9;
  realtime lat_max = 0;
  int lat_samples = 0;

  // Frame state after a beat, from its last delimiter
  // Flag a beat of IDLE control words alone, as the PCS does with its beat
  function automatic bit idle_beat(bit [1023:0] words, bit [15:0] ctrl, bit [3:0] poison, bit first, bit byp);
    idle_beat = ctrl == '1 && poison == 0 && !first && !byp;
    for (int w = 0; w < 16; w++) if (words[64*w+:64] != 64'h1) idle_beat = 0;
  endfunction

  assign rx_idle = idle_beat(rx_words, rx_ctrl, rx_poison, rx_first, rx_byp);

  function automatic bit frame_after(bit in_frame, bit [1023:0] words, bit [15:0] ctrl);
    for (int w = 0; w < 16; w++) begin
      if (ctrl[w]) begin
        if (words[64*w+:4] == 2) in_frame = 1;
        else if (words[64*w+:4] == 3 || words[64*w+:4] == 4 || words[64*w+3]) in_frame = 0;
      end
    end
    return in_frame;
  endfunction

  function automatic bit beat_match(beat_t b);
    return b.words == c_words && b.ctrl == c_ctrl && b.poison == c_poison && b.first == c_first &&
        b.byp == c_byp && b.age == c_age;
  endfunction

  always @(posedge clk_rx) begin
    if (rst_rx_n && c_ev_delete) deletes_dut++;
  end

  // An insertion is a core cycle without a beat, so it never comes with one
  int inserts_dut = 0;
  int inserts_total = 0;
  int insert_clashes = 0;

  always @(posedge clk_core) begin
    if (rst_core_n && c_ev_insert) begin
      inserts_dut++;
      inserts_total++;
      if (c_valid) insert_clashes++;
    end
  end

  always @(posedge clk_core) begin
    core_cyc <= core_cyc + 1;
    if (rst_core_n && c_valid) begin
      automatic bit plain = c_poison == 4'h0;
      automatic bit is_err = (c_ctrl == 16'hFFFF) && (c_poison == 4'hF || plain) && c_age == 0 && !c_first && !c_byp;
      for (int w = 0; w < 16; w++) if (c_words[64*w+:64] != 64'h3) is_err = 0;
      if (is_err) begin
        err_beats++;
        err_plain += int'(plain);
        out_in_frame = 0;
        if ($test$plusargs("msgdebug")) $display("%0t error beat", $realtime);
        gap_ok = 1;
      end else begin
        automatic bit done = 0;
        got++;
        while (!done && exp_q.size() > 0) begin
          if (beat_match(exp_q[0])) begin
            automatic realtime lat = $realtime - exp_q[0].t_in;
            done = 1;
            check(exp_q[0].t_in > release_before + DROP_CYCLES * rx_period,
                  $sformatf("beat age %0d was offered after the last reset ended and its first %0d cycles",
                            c_age, DROP_CYCLES));
            if (synced && got > 50) begin
              if (lat < lat_min) lat_min = lat;
              if (lat > lat_max) lat_max = lat;
              lat_samples++;
            end
            void'(exp_q.pop_front());
          end else if (synced && !gap_ok && exp_q[0].idle && !exp_q[0].frame_before) begin
            deletes_seen++;
            void'(exp_q.pop_front());
          end else if (!synced || gap_ok) begin
            if (!synced && !gap_ok)
              check(exp_q[0].t_in < release_before + TAKE_CYCLES * rx_period,
                    $sformatf("beat offered %.1f cycles after the reset ended was dropped",
                              (exp_q[0].t_in - release_before) / rx_period));
            skipped++;
            void'(exp_q.pop_front());
          end else begin
            check(0, $sformatf("beat age %0d lost, duplicated or reordered", c_age));
            void'(exp_q.pop_front());
            done = 1;
          end
        end
        check(done, "delivered beat was sent");
        synced = 1;
        gap_ok = 0;
        out_in_frame = frame_after(out_in_frame, c_words, c_ctrl);
      end
    end
  end

  // Messages, verdicts and uncorrectable pulses
  typedef struct {
    bit nack;
    bit [47:0] msg;
    bit unc;
    bit bv;
    bit bb;
    realtime t_in;
  } msg_t;
  msg_t msg_q[$];
  int msgs_sent = 0;
  int msgs_got = 0;
  bit msg_synced = 0;

  always @(posedge clk_rx) begin
    if (snoop_valid || uncorr || byp_valid) begin
      msg_t m;
      m.nack = snoop_valid;
      m.msg = snoop_msg;
      m.unc = uncorr;
      m.bv = byp_valid;
      m.bb = byp_valid && byp_bad;
      m.t_in = $realtime;
      msg_q.push_back(m);
      msgs_sent++;
      if ($test$plusargs("msgdebug")) $display("%0t send n%0d u%0d v%0d", $realtime, m.nack, m.unc, m.bv);
    end
    snoop_valid <= traffic && $urandom_range(0, 19) == 0;
    snoop_msg <= {$urandom, 16'($urandom)};
    uncorr <= traffic && $urandom_range(0, 29) == 0;
    byp_valid <= traffic && $urandom_range(0, 9) == 0;
    byp_bad <= 1'($urandom);
  end

  always @(posedge clk_core) begin
    if (rst_core_n && (c_nack_valid || c_uncorr || c_verdict_valid)) begin
      automatic bit done = 0;
      msgs_got++;
      if ($test$plusargs("msgdebug")) $display("%0t got n%0d u%0d v%0d", $realtime, c_nack_valid, c_uncorr, c_verdict_valid);
      // Until a NACK fixes the position, skip anything not yet identified
      if (!msg_synced && !c_nack_valid) done = 1;
      while (!done && msg_q.size() > 0) begin
        automatic msg_t m = msg_q.pop_front();
        if (m.nack == c_nack_valid && (!m.nack || m.msg == c_nack_msg) && m.unc == c_uncorr &&
            m.bv == c_verdict_valid && m.bb == c_verdict_bad) begin
          done = 1;
          check(m.t_in > release_before + DROP_CYCLES * rx_period,
                "message was offered after the last reset ended and its first cycles");
        end
        else check(!msg_synced, $sformatf("message lost or reordered (sent nack %0d unc %0d bv %0d, got %0d %0d %0d)", m.nack, m.unc, m.bv, c_nack_valid, c_uncorr, c_verdict_valid));
      end
      check(done, "delivered message was sent");
      if (c_nack_valid) msg_synced = 1;
    end
  end

  // Counter model
  longint model_cnt[CNT_N];
  longint hist_cnt[CNT_N][$];
  bit cnt_on = 0;
  int snaps = 0;

  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      for (int i = 0; i < CNT_N; i++) begin
        model_cnt[i] = 0;
        hist_cnt[i].delete();
      end
      rx_events <= 0;
    end else begin
      for (int i = 0; i < CNT_N; i++) begin
        model_cnt[i] += rx_events[EV_W*i+:EV_W];
        hist_cnt[i].push_back(model_cnt[i]);
        if (hist_cnt[i].size() > 200) void'(hist_cnt[i].pop_front());
      end
      for (int i = 0; i < CNT_N; i++) rx_events[EV_W*i+:EV_W] <= cnt_on ? 8'($urandom) : 8'd0;
    end
  end

  always @(posedge clk_core) begin
    if (rst_core_n && rst_rx_n && c_rxcnt_fresh && hist_cnt[0].size() > 20) begin
      for (int i = 0; i < CNT_N; i++) begin
        automatic bit found = 0;
        foreach (hist_cnt[i][k]) if (hist_cnt[i][k] == longint'(c_rxcnt[32*i+:32])) found = 1;
        check(found, $sformatf("counter %0d snapshot %0d is a recent count", i, c_rxcnt[32*i+:32]));
      end
      snaps++;
    end
  end

  // Status and configuration crossings
  realtime stat_changed = 0;
  bit word_burst = 0;
  bit word_quiet = 0;
  realtime cfg_changed = 0;
  realtime rx_released = 0;
  realtime core_released = 0;
  always @(posedge rst_rx_n) rx_released = $realtime;
  always @(posedge rst_core_n) core_released = $realtime;

  // The word field also changes in bursts of nearly every RX cycle, to meet copies in flight
  logic [HOLD_W-1:0] word_seen[$];
  realtime word_changed = 0;

  always @(posedge clk_rx) begin
    if ($urandom_range(0, 59) == 0) begin
      rx_status[HOLD_LSB-1:0] <= HOLD_LSB'($urandom);
      rx_status[STAT_W-1:HOLD_LSB+HOLD_W] <= (STAT_W - HOLD_LSB - HOLD_W)'($urandom);
      stat_changed = $realtime;
    end
    if ((!word_quiet && $urandom_range(0, 79) == 0) || (word_burst && $urandom_range(0, 1) == 0)) begin
      automatic logic [HOLD_W-1:0] word = HOLD_W'($urandom);
      rx_status[HOLD_LSB+:HOLD_W] <= word;
      word_seen.push_back(word);
      if (word_seen.size() > 64) void'(word_seen.pop_front());
      word_changed = $realtime;
    end
    rx_local <= !traffic;
    rx_remote <= 0;
    if (rst_rx_n && rst_core_n && $realtime - cfg_changed > 30 * core_period &&
        $realtime - rx_released > 30 * core_period && $realtime - core_released > 30 * core_period)
      check(cfg_rx == cfg_core, "configuration reaches the receive side");
  end

  always @(posedge clk_core) begin
    if (rst_core_n && rst_rx_n && $realtime - stat_changed > 4 * core_period + 2 * rx_period &&
        $realtime - core_released > 4 * core_period && $realtime - rx_released > 6 * core_period)
      check({c_status[STAT_W-1:HOLD_LSB+HOLD_W], c_status[HOLD_LSB-1:0]} ==
                {rx_status[STAT_W-1:HOLD_LSB+HOLD_W], rx_status[HOLD_LSB-1:0]}, "status level crosses");
    if (rst_core_n && rst_rx_n && $realtime - word_changed > 10 * core_period + 8 * rx_period &&
        $realtime - core_released > 24 * core_period && $realtime - rx_released > 24 * core_period)
      check(c_status[HOLD_LSB+:HOLD_W] == rx_status[HOLD_LSB+:HOLD_W], "status word crosses");
  end

  // Every word on the core side was presented whole on the RX side, or is the reset value
  logic [HOLD_W-1:0] word_last = 0;
  int word_copies = 0;

  always @(posedge clk_core) begin
    automatic logic [HOLD_W-1:0] word = c_status[HOLD_LSB+:HOLD_W];
    if (word != word_last) begin
      automatic bit found = (word == 0);
      foreach (word_seen[k]) if (word_seen[k] == word) found = 1;
      check(found, $sformatf("status word %02h on the core side was presented whole", word));
      word_copies++;
    end
    word_last = word;
  end

  task automatic set_cfg(bit [CFG_W-1:0] v);
    cfg_core = v;
    cfg_changed = $realtime;
  endtask

  bit cfg_hold = 0;
  always @(posedge clk_core) begin
    if (!cfg_hold && $urandom_range(0, 199) == 0) set_cfg(8'($urandom));
  end

  // Watchdog
  always @(posedge clk_core) begin
    if (core_cyc > WATCHDOG) begin
      $display("FAIL watchdog at core cycle %0d", core_cyc);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // Phase helpers
  task automatic run_core(int n);
    repeat (n) @(posedge clk_core);
  endtask

  task automatic reset_both();
    traffic = 0;
    run_core(20);
    rst_rx_n = 0;
    rst_core_n = 0;
    run_core(5);
    exp_q.delete();
    msg_q.delete();
    synced = 0;
    msg_synced = 0;
    model_in_frame = 0;
    stream.delete();
    @(negedge clk_rx) rst_rx_n = 1;
    @(negedge clk_core) rst_core_n = 1;
    set_cfg(8'($urandom));
  endtask

  task automatic start_phase(string name, realtime rxp, realtime corep);
    phase_name = name;
    rx_period = rxp;
    core_period = corep;
    reset_both();
    err_beats = 0;
    err_plain = 0;
    skipped = 0;
    deletes_seen = 0;
    deletes_dut = 0;
    inserts_dut = 0;
    lat_min = 1e9;
    lat_max = 0;
    lat_samples = 0;
    got = 0;
    phase_resets = 0;
    $display("phase %s: rx %.2f ps, core %.2f ps", name, rxp, corep);
    if ($test$plusargs("msgdebug")) $display("%0t phase start", $realtime);
  endtask

  // Reset one domain at the current time for a number of its own cycles
  task automatic reset_one(bit core, int cycles);
    bit is_error = c_ctrl == 16'hFFFF && (c_poison == 4'hF || c_poison == 4'h0) && c_age == 0 && c_words[63:0] == 64'h3;
    bit frame_open = c_valid ? !is_error && frame_after(out_in_frame, c_words, c_ctrl) : out_in_frame;

    // Assert the reset, taking the frame state from the beat on the output now
    bit [CFG_W-1:0] cfg_before = cfg_rx;
    bit [CFG_W-1:0] cfg_written = cfg_core;
    phase_resets++;
    if (core) rst_core_n = 0;
    else rst_rx_n = 0;

    // Check what a reset changes at once
    #1;
    if (core) begin
      check(!c_valid && !c_link_up, "core reset clears the beat output at once");
      check(cfg_rx == cfg_before || cfg_rx == cfg_written, "core reset keeps the receive configuration");
      out_in_frame = 0;
    end else begin
      check(!c_link_up && c_local && c_status == 0, "receive reset drops the link and status at once");
      check(c_rxcnt == 0 && !c_ovf && !c_msg_ovf, "receive reset clears the counter copies at once");
      if (frame_open) err_expected++;
    end

    // Release on a falling edge of the reset clock
    if (core) begin
      repeat (cycles) @(posedge clk_core);
      @(negedge clk_core) rst_core_n = 1;
    end else begin
      repeat (cycles) @(posedge clk_rx);
      @(negedge clk_rx) rst_rx_n = 1;
    end

    // Write the configuration in the first core cycle after a core reset, and
    // match the output afresh, because the beat registered before the reset has left
    if (core) set_cfg(8'($urandom));
    synced = 0;
    msg_synced = 0;
  endtask

  // Reset at many points of the traffic: inside a frame, between frames, in a parity
  // gap, after an insertion, and in a stall inside a frame
  task automatic reset_sweep(int mode, int count);
    string where[5] = '{"inside a frame", "between frames", "in a parity gap", "after an insertion",
                        "in a stall inside a frame"};
    for (int k = 0; k < count; k++) begin
      bit core = (mode == 2) ? bit'(k % 2) : bit'(mode);
      int cycles = $urandom_range(1, 12);
      run_core($urandom_range(120, 400));
      case (k % 5)
        0: wait (model_in_frame);
        1: wait (!model_in_frame);
        2: @(posedge clk_rx iff !rx_valid);
        3: begin
          int waited = 0;
          while (!c_ev_insert && waited < 500) begin
            @(posedge clk_core);
            waited++;
          end
        end
        default: begin
          wait (model_in_frame);
          hole = 1;
          run_core($urandom_range(2, 20));
        end
      endcase
      #(real'($urandom_range(0, 2352)));
      $display("  reset %0d: %s %s at %0t for %0d cycles", k, core ? "core" : "rx", where[k%5], $realtime, cycles);
      reset_one(core, cycles);
      hole = 0;
    end
  endtask

  task automatic end_phase(bit clean);
    int left;
    stopping = 1;
    run_core(400);
    cnt_on = 0;
    traffic = 0;
    stopping = 0;
    stream.delete();
    run_core(300);
    left = exp_q.size();
    $display("  %0d beats delivered, %0d left in FIFO, %0d deleted, %0d error beats, latency %.2f..%.2f core cycles",
             got, left, deletes_seen, err_beats, lat_min / core_period, lat_max / core_period);
    $display("  %0d insertions reported", inserts_dut);
    check(insert_clashes == 0, $sformatf("%0d insertions reported in a cycle with a beat", insert_clashes));
    check(rst_core_n && rst_rx_n ? left <= 1 : 1, "at most one beat waits below the target");
    // A reset drops deleted and kept beats alike, so deletions are matched only without one
    if ((clean || idle_rich) && phase_resets == 0)
      check(deletes_seen == deletes_dut, $sformatf("deletions seen %0d, reported %0d", deletes_seen, deletes_dut));
    for (int i = 0; i < CNT_N; i++)
      check(longint'(c_rxcnt[32*i+:32]) == (model_cnt[i] & 32'hFFFF_FFFF), "final counter snapshot exact");
    if (clean) begin
      check(err_beats == 0 && !c_ovf && !c_unf && !c_msg_ovf, "no crossing errors");
      check(lat_samples > 100 && lat_max - lat_min <= core_period + 10.0,
            $sformatf("latency constant within one cycle (%0d samples)", lat_samples));
      check(msg_q.size() == 0, "all messages delivered");
    end
  endtask

  initial begin
    rx_valid = 0;
    rx_status = 0;
    cfg_core = CFG_RESET;
    snoop_valid = 0;
    uncorr = 0;
    byp_valid = 0;

    // Status word changing faster than it can cross, then settling
    start_phase("status word", 2353.0, 2353.3);
    traffic = 1;
    cnt_on = 1;
    word_copies = 0;
    repeat (20) begin
      word_burst = 1;
      run_core($urandom_range(20, 200));
      word_burst = 0;
      word_quiet = 1;
      run_core(40);
      word_quiet = 0;
      check(c_status[HOLD_LSB+:HOLD_W] == rx_status[HOLD_LSB+:HOLD_W], "status word settles on the last value");
    end
    $display("  %0d status word copies", word_copies);
    check(word_copies > 100, "status word copied while it changed");
    end_phase(1);

    // Clean ratios
    start_phase("1:1", 2353.0, 2353.0);
    traffic = 1;
    cnt_on = 1;
    run_core(20000);
    end_phase(1);

    start_phase("rx +200 ppm", 2353.0, 2353.47);
    traffic = 1;
    cnt_on = 1;
    run_core(30000);
    end_phase(1);

    start_phase("rx -200 ppm", 2353.47, 2353.0);
    traffic = 1;
    cnt_on = 1;
    run_core(30000);
    end_phase(1);

    start_phase("2:3", 3529.5, 2353.0);
    traffic = 1;
    cnt_on = 1;
    run_core(20000);
    end_phase(1);

    // Fill above the window with idle-rich traffic at full duty
    start_phase("slow read", 2353.0, 2353.0 * 1.12);
    traffic = 1;
    cnt_on = 1;
    idle_rich = 1;
    run_core(10000);
    end_phase(0);
    idle_rich = 0;
    check(deletes_seen > 10, "idle beats deleted to re-centre");
    check(!c_ovf, "deletion prevented overflow");

    // Write side far faster than the read side
    start_phase("3:2 overflow", 2353.0, 3529.5);
    traffic = 1;
    cnt_on = 1;
    run_core(5000);
    end_phase(0);
    check(c_ovf && err_beats > 0, "overflow flagged and frames ended with an error");
    check(err_plain == 0, "frames cut by an overflow end poisoned");

    // Write gap inside a frame as long as a switch back from bypass leaves
    start_phase("switch gap", 2353.0, 2353.0);
    traffic = 1;
    cnt_on = 1;
    run_core(2000);
    wait (model_in_frame);
    hole = 1;
    run_core(40);
    hole = 0;
    run_core(2000);
    end_phase(0);
    check(!c_unf && err_beats == 0, "a 40-cycle gap kept the frame open without an underflow");

    // Write gap inside a frame beyond the stall limit
    start_phase("underflow", 2353.0, 2353.0);
    traffic = 1;
    cnt_on = 1;
    run_core(2000);
    wait (model_in_frame);
    hole = 1;
    run_core(60);
    hole = 0;
    run_core(2000);
    end_phase(0);
    check(c_unf && err_beats == 1 && err_plain == 0, "underflow flagged and the frame ended poisoned");

    // Core reset alone in mid-traffic
    start_phase("core reset", 2353.0, 2353.2);
    traffic = 1;
    cnt_on = 1;
    run_core(2900);
    cfg_hold = 1;
    run_core(100);
    @(negedge clk_core) rst_core_n = 0;
    if ($test$plusargs("msgdebug")) $display("%0t core reset", $realtime);
    cfg_changed = $realtime;
    run_core(7);
    check(!c_valid && !c_link_up, "no beats while the core is in reset");
    check(cfg_rx == cfg_core, "receive configuration kept through the core reset");
    @(negedge clk_core) rst_core_n = 1;
    set_cfg(8'hC3);
    synced = 0;
    got = 0;
    msg_synced = 0;
    run_core(60);
    check(c_link_up, "link back after core reset");
    check(cfg_rx == 8'hC3, "configuration written in the first cycle after reset arrives");
    cfg_hold = 0;
    run_core(3000);
    end_phase(1);

    // Receive reset alone in mid-traffic
    start_phase("rx reset", 2353.2, 2353.0);
    traffic = 1;
    cnt_on = 1;
    run_core(3000);
    wait (model_in_frame);
    @(negedge clk_rx) rst_rx_n = 0;
    run_core(6);
    check(!c_link_up && c_local, "core sees link down during receive reset");
    @(negedge clk_rx) rst_rx_n = 1;
    synced = 0;
    got = 0;
    gap_ok = 1;
    msg_synced = 0;
    model_in_frame = 0;
    run_core(60);
    check(c_link_up, "link back after receive reset");
    run_core(3000);
    end_phase(0);
    check(err_beats == 1 && err_plain == 1, "frame in progress ended with ERROR words, not poisoned, on receive reset");
    check(!c_ovf && !c_unf, "no overflow after receive reset");
    check(inserts_total > 0, "idle insertions reported between frames");

    // Receive resets alone at many phases
    start_phase("rx reset sweep", 2353.2, 2353.0);
    traffic = 1;
    cnt_on = 1;
    err_expected = 0;
    reset_sweep(0, 25);
    run_core(2000);
    end_phase(0);
    $display("  %0d error beats expected for frames open at the reset", err_expected);
    check(err_beats == err_expected && err_plain == err_beats,
          "each frame open at a receive reset ended with one error beat of ERROR words, not poisoned");
    check(!c_ovf && !c_unf && !c_msg_ovf, "no crossing errors over receive resets");

    // Core resets alone at many phases
    start_phase("core reset sweep", 2353.0, 2353.2);
    traffic = 1;
    cnt_on = 1;
    err_expected = 0;
    reset_sweep(1, 25);
    run_core(2000);
    end_phase(0);
    check(err_beats == 0, "a core reset ends no frame with an error beat");
    check(!c_ovf && !c_unf && !c_msg_ovf, "no crossing errors over core resets");

    // Resets of either domain with the FIFO near its high mark
    start_phase("mixed reset sweep, slow read", 2353.0, 2353.0 * 1.12);
    traffic = 1;
    cnt_on = 1;
    idle_rich = 1;
    err_expected = 0;
    reset_sweep(2, 20);
    run_core(2000);
    end_phase(0);
    idle_rich = 0;
    check(err_beats == err_expected, "each frame open at a receive reset ended with one error beat");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
