// Encoder testbench

module tb_fenc;
  parameter int SYMS = 100;
  localparam int NCW = 60;
  localparam int NBEATS = 5 * NCW;
  localparam int CW_SYMS = 544;
  localparam int LOOP = 7;
  localparam int LAT = 3;
  localparam int WATCHDOG = 20000;
  localparam logic [9:0] LINE_MASK = 10'h2D5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1027:0] beat;
  logic beat_valid;
  logic beat_marker;
  logic [3:0] beat_mark;
  logic req;
  logic req_first;
  logic [SYMS*10-1:0] sym;
  logic cw_start;
  logic [6:0] cw_off;
  logic cw_marker;
  logic [1:0] ts_fire;

  bd_fenc #(
      .SYMS(SYMS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bd_lane_tx_beat       (beat),
      .bd_lane_tx_beat_valid (beat_valid),
      .bd_lane_tx_beat_marker(beat_marker),
      .bd_lane_tx_beat_mark  (beat_mark),
      .bd_fenc_req           (req),
      .bd_fenc_req_first     (req_first),
      .bd_fenc_sym           (sym),
      .bd_fenc_cw_start      (cw_start),
      .bd_fenc_cw_off        (cw_off),
      .bd_fenc_cw_marker     (cw_marker),
      .bd_fenc_ts_fire       (ts_fire)
  );

  always #1 clk = ~clk;

  // Reference data
  logic [1027:0] beats[NBEATS];
  logic [7:0] side[NBEATS];
  logic [9:0] codewords[NCW*CW_SYMS];
  logic markers[NCW];
  int arrival[NBEATS];

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int line_checks = 0;
  int flag_checks = 0;
  int latency_checks = 0;
  int req_checks = 0;
  int reset_lines = 0;
  bit offsets_seen[SYMS];

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 400) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [1027:0] random_beat();
    logic [1027:0] value;
    for (int w = 0; w < 1028; w += 4) value[w+:4] = 4'($urandom);
    return value;
  endfunction

  // Answer each request exactly one loop later, in order
  logic [LOOP-2:0] req_sr = '0;
  logic [LOOP-2:0] first_sr = '0;
  int next_beat = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    // Drop requests in flight when the encoder is reset
    if (!rst_n) begin
      req_sr <= '0;
      first_sr <= '0;
      next_beat <= 0;
      beat_valid <= 1'b0;
    end else begin
      req_sr <= {req_sr[LOOP-3:0], req && rst_n};
      first_sr <= {first_sr[LOOP-3:0], req_first && rst_n};
      beat_valid <= 1'b0;
      beat <= random_beat();
      beat_marker <= 1'b0;
      beat_mark <= 4'($urandom);
      if (req_sr[LOOP-2]) begin
        check(first_sr[LOOP-2] == (next_beat % 5 == 0), $sformatf("req_first on beat %0d", next_beat
              ));
        req_checks++;
        beat_valid <= 1'b1;
        if (next_beat < NBEATS) begin
          beat <= beats[next_beat];
          beat_marker <= side[next_beat][4];
          beat_mark <= side[next_beat][3:0];
          arrival[next_beat] <= cycle + 1;
        end else begin
          beat <= '0;
          beat_marker <= 1'b0;
          beat_mark <= 4'd0;
        end
        next_beat <= next_beat + 1;
      end
    end
  end

  // Check every output line against the reedsolo codewords
  int line = -1;
  int first_cycle;
  always @(posedge clk) begin
    automatic int out_cycle = cycle;
    automatic int base;
    automatic int exp_fire;
    automatic bit exp_start;
    automatic int exp_off;
    automatic int exp_cw;
    if (!rst_n) line = -1;
    if (rst_n && line < 0 && cw_start) begin
      line = 0;
      first_cycle = out_cycle;
      check(cw_off == 7'd0, "first codeword starts at position 0");
    end
    if (line >= 0 && (line + 1) * SYMS <= NCW * CW_SYMS) begin
      base = line * SYMS;
      exp_start = 1'b0;
      exp_off = 0;
      exp_cw = 0;
      exp_fire = 0;
      for (int k = 0; k < SYMS; k++) begin
        automatic int idx = base + k;
        automatic int cw = idx / CW_SYMS;
        automatic int s = idx % CW_SYMS;
        automatic logic [9:0] want = codewords[idx] ^ (s >= 96 ? LINE_MASK : 10'd0);
        if (s == 0) begin
          exp_start = 1'b1;
          exp_off = k;
          exp_cw = cw;
        end
        for (int blk = 0; blk < 20; blk++) begin
          if (s == (257 * blk) / 10 && side[5*cw+blk/4][blk%4]) exp_fire++;
        end
        if (sym[10*k+:10] !== want) begin
          check(1'b0, $sformatf(
                "line %0d pos %0d (cw %0d sym %0d) got %03x want %03x",
                line,
                k,
                cw,
                s,
                sym[10*k+:10],
                want
                ));
        end
        // Each beat's first symbol must leave exactly LAT cycles after the beat arrived
        for (int b = 0; b < 5; b++) begin
          if (s == (1028 * b) / 10) begin
            check(out_cycle - arrival[5*cw+b] == LAT, $sformatf(
                  "beat %0d latency %0d", 5 * cw + b, out_cycle - arrival[5*cw+b]));
            latency_checks++;
          end
        end
      end
      check(1'b1, "line");
      line_checks++;
      check(cw_start == exp_start && (!exp_start || int'(cw_off) == exp_off), $sformatf(
            "line %0d cw_start %0d off %0d, want %0d off %0d",
            line,
            cw_start,
            cw_off,
            exp_start,
            exp_off
            ));
      check(!exp_start || cw_marker == markers[exp_cw], $sformatf("line %0d cw_marker", line));
      check(int'(ts_fire) == (exp_fire > 3 ? 3 : exp_fire), $sformatf(
            "line %0d ts_fire %0d want %0d", line, ts_fire, exp_fire));
      if (exp_start) offsets_seen[exp_off] = 1'b1;
      flag_checks++;
      line++;
    end
  end

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    $readmemh({dir, "/beats.hex"}, beats);
    $readmemh({dir, "/beat_side.hex"}, side);
    $readmemh({dir, "/codewords.hex"}, codewords);
    $readmemh({dir, "/markers.hex"}, markers);
    $display("tb_fenc: SYMS=%0d, %0d codewords", SYMS, NCW);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic, then run the whole stream again from the first cycle after it
    while (cycle < WATCHDOG && line < NCW * CW_SYMS / SYMS / 2) @(posedge clk);
    $display("tb_fenc: reset after %0d lines", line_checks);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_lines = line_checks;
    rst_n <= 1'b1;
    while (cycle < WATCHDOG && !(line >= 0 && (line + 1) * SYMS > NCW * CW_SYMS)) begin
      @(posedge clk);
      if (cycle % 2000 == 0) $display("tb_fenc: cycle %0d, %0d lines checked", cycle, line_checks);
    end
    check(cycle < WATCHDOG, "watchdog");
    check(offsets_seen.sum() with (int'(item)) == SYMS / 4, $sformatf(
          "%0d of %0d codeword offsets covered", offsets_seen.sum() with (int'(item)), SYMS / 4));
    check(line_checks == reset_lines + NCW * CW_SYMS / SYMS, $sformatf(
          "%0d lines checked", line_checks));
    $display("tb_fenc: %0d lines, %0d flag sets, %0d beat latencies, %0d requests checked",
             line_checks, flag_checks, latency_checks, req_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fenc failed");
    $finish;
  end
endmodule
