// Client bus statistics tap testbench

module tb_csr_tap;

  localparam int SEGS = 8;
  localparam int COUNTS = 12;
  localparam int LATENCY = 5;
  localparam int HIST = 8;
  localparam int CLIENT_MAX = 9212;
  localparam int FRAME_MIN = 64;
  localparam int FRAME_MAX = 9216;

  // Counter indexes of the register map
  localparam int FRAMES_OK = 0;
  localparam int FCS_ERR = 1;
  localparam int LEN_ERR = 2;
  localparam int POISONED = 3;
  localparam int BIN_64 = 4;
  localparam int CLIENT_ERR = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // One bus per side: index 0 is the TX side (client lengths), 1 the RX side
  logic bus_valid[2];
  logic [SEGS-1:0] bus_sop[2];
  logic [SEGS-1:0] bus_eop[2];
  logic [SEGS-1:0] bus_err[2];
  logic [SEGS*4-1:0] bus_empty[2];
  logic [SEGS*3-1:0] bus_status[2];
  wire [COUNTS*2-1:0] out_frame[2];
  wire [15:0] out_bytes[2];
  wire [1:0] out_retry[2];

  initial begin
    for (int d = 0; d < 2; d++) begin
      bus_valid[d] = 1'b0;
      bus_sop[d] = '0;
      bus_eop[d] = '0;
      bus_err[d] = '0;
      bus_empty[d] = '0;
      bus_status[d] = '0;
    end
  end

  bd_csr_tap #(
      .LINE(1)
  ) u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .tap_valid       (bus_valid[0]),
      .tap_sop         (bus_sop[0]),
      .tap_eop         (bus_eop[0]),
      .tap_err         (bus_err[0]),
      .tap_empty       (bus_empty[0]),
      .tap_status      (bus_status[0]),
      .bd_csr_tap_frame(out_frame[0]),
      .bd_csr_tap_bytes(out_bytes[0]),
      .bd_csr_tap_retry(out_retry[0])
  );

  bd_csr_tap #(
      .LINE(0)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .tap_valid       (bus_valid[1]),
      .tap_sop         (bus_sop[1]),
      .tap_eop         (bus_eop[1]),
      .tap_err         (bus_err[1]),
      .tap_empty       (bus_empty[1]),
      .tap_status      (bus_status[1]),
      .bd_csr_tap_frame(out_frame[1]),
      .bd_csr_tap_bytes(out_bytes[1]),
      .bd_csr_tap_retry(out_retry[1])
  );

  // Expected outputs of each beat, as one record
  typedef struct {
    int count[COUNTS];
    int bytes;
    int retry;
  } expect_t;

  expect_t hist[2][HIST];
  longint totals[2][COUNTS + 2];

  // Traffic shape, changed by each phase
  int max_len = 1600;
  int long_pct = 0;
  int idle_pct = 10;
  int gap_pct = 20;
  int mark_pct = 0;

  // Frame in progress on each bus
  int seg_left[2];
  int cur_len[2];
  int cur_err[2];
  int cur_status[2];

  int errors = 0;
  int phase_errors = 0;
  int passed = 0;
  int failed = 0;
  int ends_seen[2];
  int double_ends[2];

  function automatic void fail(string msg);
    errors++;
    phase_errors++;
    if (phase_errors <= 10) $display("  ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic int bin_of(int len);
    if (len == 64) return 0;
    if (len < 128) return 1;
    if (len < 256) return 2;
    if (len < 512) return 3;
    if (len < 1024) return 4;
    if (len < 1519) return 5;
    return 6;
  endfunction

  // Reference rules of the register map for one frame end
  function automatic void grade(input int d, input int len, input int err, input int status,
                                inout expect_t e);
    if (d == 0) begin
      int line;
      line = len < 60 ? 64 : (len > CLIENT_MAX ? FRAME_MAX : len + 4);
      if (err != 0) e.count[CLIENT_ERR]++;
      else if (len > CLIENT_MAX) e.count[LEN_ERR]++;
      else begin
        e.count[FRAMES_OK]++;
        e.bytes += line;
      end
      e.count[BIN_64+bin_of(line)]++;
    end else begin
      case (status)
        0: begin
          e.count[FRAMES_OK]++;
          e.bytes += len;
        end
        1: e.count[FCS_ERR]++;
        2: e.count[LEN_ERR]++;
        3: e.count[POISONED]++;
        4: e.retry++;
        default: e.count[CLIENT_ERR]++;
      endcase
      if (status != 4 && len >= FRAME_MIN && len <= FRAME_MAX) e.count[BIN_64+bin_of(len)]++;
    end
  endfunction

  function automatic int pick_len();
    if ($urandom_range(99) < long_pct) return $urandom_range(9100, 20000);
    if ($urandom_range(9) == 0) return $urandom_range(1, 70);
    return $urandom_range(1, max_len);
  endfunction

  // Build the beat of one bus for the next rising edge and its expected counts
  function automatic void make_beat(input int d, output expect_t e);
    int sops;
    int eops;
    int s;
    for (int c = 0; c < COUNTS; c++) e.count[c] = 0;
    e.bytes = 0;
    e.retry = 0;
    bus_sop[d] = '0;
    bus_eop[d] = '0;
    bus_err[d] = $urandom();
    bus_empty[d] = {$urandom(), $urandom()};
    bus_status[d] = {$urandom(), $urandom()};
    bus_valid[d] = $urandom_range(99) >= idle_pct;
    if (!bus_valid[d]) return;
    sops = 0;
    eops = 0;
    s = 0;
    while (s < SEGS) begin
      if (seg_left[d] == 0) begin
        // Between frames: a gap segment, an end mark that counts nowhere, or a new frame if
        // the beat allows
        if ($urandom_range(99) < gap_pct) begin
          s++;
          continue;
        end
        if (d == 1 && $urandom_range(99) < mark_pct && eops < 2) begin
          int empty;
          empty = $urandom_range(15);
          bus_eop[d][s] = 1'b1;
          bus_empty[d][4*s+:4] = 4'(empty);
          bus_status[d][3*s+:3] = 3'd5;
          eops++;
          s++;
          continue;
        end
        if (sops == 2 || eops == 2) break;
        cur_len[d] = pick_len();
        cur_err[d] = $urandom_range(7) == 0;
        cur_status[d] = $urandom_range(7) < 4 ? 0 : $urandom_range(7);
        // The MAC cuts a received frame one byte past the maximum, with length error status
        if (d == 1 && cur_len[d] > FRAME_MAX) begin
          cur_len[d] = FRAME_MAX + 1;
          cur_status[d] = 2;
        end
        seg_left[d] = (cur_len[d] + 15) / 16;
        bus_sop[d][s] = 1'b1;
        sops++;
      end
      // A segment of the open frame
      seg_left[d]--;
      if (bus_sop[d][s] == 1'b0) bus_err[d][s] = 1'($urandom());
      if (seg_left[d] == 0) begin
        int empty;
        empty = (16 - cur_len[d] % 16) % 16;
        bus_eop[d][s] = 1'b1;
        bus_empty[d][4*s+:4] = 4'(empty);
        bus_err[d][s] = d == 0 ? 1'(cur_err[d]) : 1'b0;
        bus_status[d][3*s+:3] = d == 1 ? 3'(cur_status[d]) : 3'($urandom());
        grade(d, cur_len[d], cur_err[d], cur_status[d], e);
        eops++;
      end
      s++;
    end
    if (eops == 2) double_ends[d]++;
    ends_seen[d] += eops;
    // The TX bus has no status and the RX bus no error mark
    if (d == 0) bus_status[d] = '0;
    else bus_err[d] = '0;
  endfunction

  // Compare the outputs with the beat driven LATENCY cycles before
  function automatic void check_outputs(input int d);
    expect_t e;
    string side;
    e = hist[d][int'((cyc + HIST - LATENCY) % HIST)];
    side = d == 0 ? "TX" : "RX";
    for (int c = 0; c < COUNTS; c++) begin
      if (int'(out_frame[d][2*c+:2]) != e.count[c])
        fail($sformatf("%s counter %0d: %0d, expected %0d", side, c, out_frame[d][2*c+:2], e.count[c]));
      totals[d][c] += out_frame[d][2*c+:2];
    end
    if (int'(out_bytes[d]) != e.bytes)
      fail($sformatf("%s bytes %0d, expected %0d", side, out_bytes[d], e.bytes));
    if (int'(out_retry[d]) != e.retry)
      fail($sformatf("%s retry ends %0d, expected %0d", side, out_retry[d], e.retry));
    totals[d][COUNTS] += out_bytes[d];
    totals[d][COUNTS+1] += out_retry[d];
  endfunction

  // Drive on the falling edge and check what the last rising edge produced
  bit running = 0;

  always @(negedge clk) begin
    if (rst_n && running) begin
      for (int d = 0; d < 2; d++) begin
        expect_t e;
        check_outputs(d);
        make_beat(d, e);
        hist[d][int'(cyc%HIST)] = e;
      end
    end else begin
      for (int d = 0; d < 2; d++) begin
        expect_t e;
        for (int c = 0; c < COUNTS; c++) e.count[c] = 0;
        e.bytes = 0;
        e.retry = 0;
        hist[d][int'(cyc%HIST)] = e;
        bus_valid[d] = 1'b0;
      end
    end
  end

  task automatic run_phase(input string name, input int cycles);
    phase_errors = 0;
    for (int d = 0; d < 2; d++) begin
      ends_seen[d] = 0;
      double_ends[d] = 0;
      for (int c = 0; c < COUNTS + 2; c++) totals[d][c] = 0;
    end
    $display("test: phase %s, %0d cycles", name, cycles);
    running = 1;
    repeat (cycles) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      $display("  %s: %0d ends, %0d beats with two ends, %0d OK frames, %0d bytes OK, %0d length errors",
               d == 0 ? "TX" : "RX", ends_seen[d], double_ends[d], totals[d][FRAMES_OK], totals[d][COUNTS],
               totals[d][LEN_ERR]);
      if (ends_seen[d] == 0) fail("no frame ended");
    end
    if (phase_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, phase_errors);
    end
  endtask

  // Reset while frames are open, and drive again from a closed bus in the first
  // cycle after the reset
  task automatic reset_midframe();
    running = 0;
    @(negedge clk);
    rst_n = 1'b0;
    for (int d = 0; d < 2; d++) begin
      seg_left[d] = 0;
      for (int h = 0; h < HIST; h++) begin
        for (int c = 0; c < COUNTS; c++) hist[d][h].count[c] = 0;
        hist[d][h].bytes = 0;
        hist[d][h].retry = 0;
      end
    end
    repeat ($urandom_range(1, 3)) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test: csr tap seed %0d", seed);
    for (int d = 0; d < 2; d++) seg_left[d] = 0;
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1'b1;

    // Minimum frames pack two ends and a third start into many beats
    max_len = 64;
    idle_pct = 5;
    gap_pct = 5;
    run_phase("short frames", 20_000);

    max_len = 1600;
    idle_pct = 15;
    gap_pct = 20;
    mark_pct = 3;
    run_phase("mixed frames with gaps and end marks", 40_000);

    max_len = 9216;
    long_pct = 10;
    idle_pct = 10;
    gap_pct = 10;
    mark_pct = 0;
    run_phase("long and oversize frames", 60_000);

    max_len = 300;
    long_pct = 2;
    mark_pct = 2;
    for (int n = 0; n < 10; n++) begin
      reset_midframe();
      run_phase($sformatf("after reset %0d", n), $urandom_range(200, 3000));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "csr tap test failed");
    $finish;
  end

endmodule
