// TX latency at full rate

  import "DPI-C" function void bd_model_slot_request(
    input int dir,
    input longint now
  );
  import "DPI-C" function void bd_model_slot_window(
    input int dir,
    input int cycles
  );

  // Model figures of the TX latency to the START block header, first sends only
  localparam int STAT_START_LAT = 240;
  localparam int START_LAT_COUNT = 0;
  localparam int START_LAT_MAX = 1;
  localparam int START_LAT_MIN = 2;
  localparam int START_LAT_MAX_CLIENT = 3;
  localparam int START_LAT_MAX_TAKEN = 4;
  localparam int START_LAT_MAX_HEADER = 5;
  localparam int START_LAT_MAX_LEN = 6;
  localparam int START_LAT_MAX_NEAR = 7;
  localparam int START_LAT_REPLAYS = 8;
  localparam int START_LAT_NEAR_COUNT = 9;
  localparam int START_LAT_NEAR_MAX = 10;
  localparam int START_LAT_FAR_MAX = 11;
  localparam int START_LAT_REQUESTS = 12;
  localparam int START_LAT_BYTE_COUNT = 13;
  localparam int START_LAT_BYTE_MIN = 14;
  localparam int START_LAT_BYTE_MAX = 15;
  localparam int START_LAT_BINS = 20;

  function automatic longint start_lat(input int dir, input int field);
    return bd_model_stat(dir, STAT_START_LAT + field);
  endfunction

  // Latency histogram of one line, the bins that hold frames
  task automatic report_start_latency(input int dir);
    string name = dir == 0 ? "A" : "B";
    string counts = "";
    string near = "";
    for (int b = 0; b < 64; b++)
      if (start_lat(dir, START_LAT_BINS + b) > 0)
        counts = {counts, $sformatf(" %0d:%0d", b, start_lat(dir, START_LAT_BINS + b))};
    $display("[%0d] TX latency %s to the START header: %0d first sends, min %0d, max %0d cycles, %0d replayed STARTs left out",
             cycle, name, start_lat(dir, START_LAT_COUNT), start_lat(dir, START_LAT_MIN),
             start_lat(dir, START_LAT_MAX), start_lat(dir, START_LAT_REPLAYS));
    $display("[%0d] TX latency %s by cycles (latency:frames)%s", cycle, name, counts);
    if (start_lat(dir, START_LAT_MAX_NEAR) != 0) near = ", taken near a NACK slot request";
    if (start_lat(dir, START_LAT_COUNT) > 0)
      $display("[%0d] TX latency %s longest: client frame %0d of %0d bytes on the line, taken in cycle %0d, START header on the lanes in cycle %0d%s",
               cycle, name, start_lat(dir, START_LAT_MAX_CLIENT), start_lat(dir, START_LAT_MAX_LEN),
               start_lat(dir, START_LAT_MAX_TAKEN), start_lat(dir, START_LAT_MAX_HEADER), near);
  endtask

  // Use case 3: both clients at full rate with 64-byte frames and then mixed ones, marker period 16 unless +period
  // is given. Every START then waits behind a full MAC word buffer, and some wait through a marker beat as well.
  task automatic test_txlat_full();
    bit up;
    int buffers[8];
    int period_log2 = 4;
    void'($value$plusargs("period=%d", period_log2));
    void'(equal_buffers(2000, buffers));
    $display("[%0d] marker period %0d codewords, retry and credits off", cycle, 1 << period_log2);
    start_link(0, 0, period_log2, buffers, up);
    if (!up) return;

    // Queue about 6,000 cycles of 64-byte frames, then mixed frames
    load(driver_a, "min64.pcap", 16);
    load(driver_b, "min64.pcap", 16);
    load(driver_a, "mixed.pcap", 2);
    load(driver_b, "mixed.pcap", 2);
    run_traffic(60000);
    finish_both(1, 1);

    // Check the latency of every frame on both lines
    check(bd_model_stat(0, STAT_TX_LAT_COUNT) > 8000 && bd_model_stat(1, STAT_TX_LAT_COUNT) > 8000,
          "TX latency measured on both lines");
    measured("TX latency A at full rate, client beat to first frame byte on lanes",
             real'(bd_model_stat(0, STAT_TX_LAT_MAX)), 24.0, 1, "cycles");
    measured("TX latency B at full rate, client beat to first frame byte on lanes",
             real'(bd_model_stat(1, STAT_TX_LAT_MAX)), 24.0, 1, "cycles");

    // Compare the START header measure of txlat_nack with the first byte measure on the same frames
    for (int dir = 0; dir < 2; dir++) begin
      report_start_latency(dir);
      $display("[%0d] %s line: first frame byte %0d to %0d cycles after the START header symbol", cycle,
               dir == 0 ? "A" : "B", start_lat(dir, START_LAT_BYTE_MIN), start_lat(dir, START_LAT_BYTE_MAX));
      check(start_lat(dir, START_LAT_COUNT) == bd_model_stat(dir, STAT_TX_LAT_COUNT) &&
            start_lat(dir, START_LAT_BYTE_COUNT) == start_lat(dir, START_LAT_COUNT),
            $sformatf("%s line: START header latency taken on the %0d frames of the first byte measure (%0d)",
                      dir == 0 ? "A" : "B", bd_model_stat(dir, STAT_TX_LAT_COUNT), start_lat(dir, START_LAT_COUNT)));
      check(start_lat(dir, START_LAT_MAX) <= bd_model_stat(dir, STAT_TX_LAT_MAX) &&
            start_lat(dir, START_LAT_MAX) + start_lat(dir, START_LAT_BYTE_MAX) >= bd_model_stat(dir, STAT_TX_LAT_MAX),
            $sformatf("%s line: START header maximum %0d at most the first byte maximum %0d, less at most the header to byte gap",
                      dir == 0 ? "A" : "B", start_lat(dir, START_LAT_MAX), bd_model_stat(dir, STAT_TX_LAT_MAX)));
    end
  endtask

  // NACK slot requests of each port, read at the request into its MAC. With credits off and both sessions up, only a
  // NACK asks for slots.
  bit slot_watch = 0;
  bit slot_high[2] = '{0, 0};
  int slot_hold[2] = '{0, 0};
  int slot_hold_min[2] = '{1 << 30, 1 << 30};
  int slot_hold_max[2] = '{0, 0};
  longint slot_rises[2] = '{0, 0};

  function automatic void slot_sample(input int dir, input logic request);
    if (!slot_watch) return;
    if (request === 1'b1) begin
      if (!slot_high[dir]) begin
        bd_model_slot_request(dir, now_fs());
        slot_rises[dir]++;
        slot_hold[dir] = 0;
      end
      slot_hold[dir]++;
      slot_high[dir] = 1;
    end else if (slot_high[dir]) begin
      if (slot_hold[dir] < slot_hold_min[dir]) slot_hold_min[dir] = slot_hold[dir];
      if (slot_hold[dir] > slot_hold_max[dir]) slot_hold_max[dir] = slot_hold[dir];
      slot_high[dir] = 0;
    end
  endfunction

  always @(posedge clk_a) slot_sample(0, u_port_a.bd_pcs_slot_req);
  always @(posedge clk_b) slot_sample(1, u_port_b.bd_pcs_slot_req);

  // A frame taken within 8 beats (8.7 cycles) either side of a slot request counts as taken while slot beats are
  // placed. LLR_NACK.RESEND is short, so that B's outstanding NACK is resent as soon as the slot debt allows.
  localparam int TXLAT_NEAR_CYCLES = 9;
  localparam int TXLAT_RESEND = 128;
  localparam int TXLAT_NEAR_FRAMES = 1000;

  // Queue 64-byte frames and the frames of up to 1,514 bytes of the mixed file, for about 1,000 cycles
  task automatic txlat_short_frames(input bd_top_driver driver);
    int count;
    load(driver, "min64.pcap", 2);
    count = bd_pcap_load({CASES, "/mixed.pcap"});
    for (int i = 0; i < count; i++) begin
      bd_top_frame f;
      if (bd_pcap_len(i) > 1514) continue;
      f = new();
      f.bytes = new[bd_pcap_len(i)];
      foreach (f.bytes[k]) f.bytes[k] = 8'(bd_pcap_byte(i, k));
      f.cls = i % 8;
      driver.add(f);
    end
  endtask

  task automatic txlat_keep_busy(input bit with_a);
    if (driver_b.pending() < 800) txlat_short_frames(driver_b);
    if (with_a && driver_a.pending() < 800) txlat_short_frames(driver_a);
  endtask

  task automatic txlat_progress(input string phase, input int round);
    $display("[%0d] %s round %0d: B measured %0d first sends, max %0d cycles, %0d taken near a NACK slot request (max %0d), %0d slot requests, %0d NACKs on B's line",
             cycle, phase, round, start_lat(1, START_LAT_COUNT), start_lat(1, START_LAT_MAX),
             start_lat(1, START_LAT_NEAR_COUNT), start_lat(1, START_LAT_NEAR_MAX), slot_rises[1],
             bd_model_stat(1, STAT_NACK_MSGS));
  endtask

  // Use case 3 with retry on: B's client at full rate with frames of 64 to 1,518 bytes while B keeps sending NACKs.
  // First A's client is idle and a codeword of A's line is lost every 234 cycles, so that B's NACK stays
  // outstanding and is resent between the new ones. Then A's client runs at full rate too, so that A replays and
  // its line shows replayed STARTs beside first sends.
  task automatic test_txlat_nack();
    bit up;
    int buffers[8];
    int period_log2 = 4;
    int rounds = 40;
    int nack = 1;
    longint nacks0;
    string loss = "codewords of A's line lost";
    void'($value$plusargs("period=%d", period_log2));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("nack=%d", nack));
    watchdog_limit = 400000;
    void'(equal_buffers(2000, buffers));
    if (nack == 0) loss = "no codeword lost";
    $display("[%0d] marker period %0d codewords, retry on, credits off, NACK resend %0d cycles, %0d rounds, %s", cycle,
             1 << period_log2, TXLAT_RESEND, rounds, loss);
    start_link(1, 0, period_log2, buffers, up);
    if (!up) return;
    regs_b.apb.write(BD_REG_LLR_NACK, 32'(TXLAT_RESEND));
    bd_model_slot_window(0, TXLAT_NEAR_CYCLES);
    bd_model_slot_window(1, TXLAT_NEAR_CYCLES);
    slot_watch = 1;
    nacks0 = bd_model_stat(1, STAT_NACK_MSGS);
    txlat_keep_busy(0);
    cycles_a(500);

    // Lose codewords of A's idle line, so that B's NACK stays outstanding
    for (int round = 0; round < rounds; round++) begin
      if (nack != 0) uncorrectable_once(0);
      txlat_keep_busy(0);
      cycles_a(220);
      txlat_progress("idle A", round);
    end

    // Lose codewords of A's busy line, so that A replays
    regs_b.apb.write(BD_REG_LLR_NACK, 32'(RETRY_RESEND));
    for (int round = 0; round < rounds; round++) begin
      if (nack != 0) uncorrectable_once(0);
      txlat_keep_busy(1);
      cycles_a(470);
      txlat_progress("busy A", round);
    end

    // Drain and check delivery
    driver_a.frames = driver_a.frames[0:driver_a.next_head];
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    settle(3 * RETRY_TIMEOUT);
    slot_watch = 0;
    finish_retry(1, 1, 1);
    report_start_latency(0);
    report_start_latency(1);
    for (int dir = 0; dir < 2; dir++)
      if (slot_rises[dir] > 0)
        $display("[%0d] %s: %0d NACK slot requests, held %0d to %0d cycles, %0d frames taken near one of them (max %0d cycles), max %0d cycles for the others",
                 cycle, dir == 0 ? "A" : "B", slot_rises[dir], slot_hold_min[dir], slot_hold_max[dir],
                 start_lat(dir, START_LAT_NEAR_COUNT), start_lat(dir, START_LAT_NEAR_MAX),
                 start_lat(dir, START_LAT_FAR_MAX));

    // Mapping: every client frame measured once at its first send, replays apart
    for (int dir = 0; dir < 2; dir++)
      check(start_lat(dir, START_LAT_COUNT) == bd_model_stat(dir, STAT_CLIENT_FRAMES),
            $sformatf("%s line: TX latency taken once for each of the %0d client frames (%0d taken)",
                      dir == 0 ? "A" : "B", bd_model_stat(dir, STAT_CLIENT_FRAMES), start_lat(dir, START_LAT_COUNT)));
    if (nack != 0) begin
      check(start_lat(0, START_LAT_REPLAYS) > 0 &&
            start_lat(0, START_LAT_REPLAYS) == bd_model_stat(0, STAT_LINE_REPLAYS),
            $sformatf("A line: all %0d replayed STARTs left out of the latency (%0d)",
                      bd_model_stat(0, STAT_LINE_REPLAYS), start_lat(0, START_LAT_REPLAYS)));
      check(slot_rises[1] > 0 && slot_hold_min[1] >= 8,
            $sformatf("B asked for NACK slots %0d times, each request held at least 8 cycles (shortest %0d)",
                      slot_rises[1], slot_hold_min[1]));
      check(start_lat(1, START_LAT_NEAR_COUNT) >= TXLAT_NEAR_FRAMES,
            $sformatf("B: at least %0d frames taken within 8 beats of a NACK slot request (%0d)", TXLAT_NEAR_FRAMES,
                      start_lat(1, START_LAT_NEAR_COUNT)));
    end
    check(slot_rises[1] == bd_model_stat(1, STAT_NACK_MSGS) - nacks0,
          $sformatf("B: one slot request for each of the %0d NACKs on B's line (%0d requests)",
                    bd_model_stat(1, STAT_NACK_MSGS) - nacks0, slot_rises[1]));
    measured("TX latency B with NACK slot beats, client beat to START header on lanes",
             real'(start_lat(1, START_LAT_MAX)), 24.0, 1, "cycles");
  endtask

  function automatic bit txlat_test_known(input string name);
    return name == "txlat_full" || name == "txlat_nack";
  endfunction

  task automatic run_txlat_test(input string name);
    case (name)
      "txlat_full": test_txlat_full();
      "txlat_nack": test_txlat_nack();
      default: check(0, {"known test name ", name});
    endcase
  endtask
