// Syndrome unit testbench

module tb_fsyn;
  parameter int SYMS = 100;
  localparam int D = (SYMS == 100) ? 32 : 76;
  localparam int SYN_LAT = 2;
  localparam int MAX_LINES = 4000;
  localparam int MAX_CW = 200;
  localparam int WATCHDOG = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [SYMS*10-1:0] sym;
  logic valid;
  logic cw_start;
  logic [6:0] cw_off;
  logic cw_marker;
  logic syn_valid;
  logic [299:0] syn;
  logic syn_nz;
  logic syn_marker;
  logic [SYMS*10-1:0] raw_sym;
  logic raw_valid;
  logic raw_cw_start;
  logic [6:0] raw_cw_off;
  logic raw_cw_marker;
  logic [SYMS*10-1:0] dly_sym;
  logic dly_valid;
  logic dly_cw_start;
  logic [6:0] dly_cw_off;
  logic dly_cw_marker;

  bd_fsyn #(
      .SYMS(SYMS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bd_lane_rx_sym       (sym),
      .bd_lane_rx_valid     (valid),
      .bd_lane_rx_cw_start  (cw_start),
      .bd_lane_rx_cw_off    (cw_off),
      .bd_lane_rx_cw_marker (cw_marker),
      .bd_fsyn_syn_valid    (syn_valid),
      .bd_fsyn_syn          (syn),
      .bd_fsyn_syn_nz       (syn_nz),
      .bd_fsyn_syn_marker   (syn_marker),
      .bd_fsyn_raw_sym      (raw_sym),
      .bd_fsyn_raw_valid    (raw_valid),
      .bd_fsyn_raw_cw_start (raw_cw_start),
      .bd_fsyn_raw_cw_off   (raw_cw_off),
      .bd_fsyn_raw_cw_marker(raw_cw_marker),
      .bd_fsyn_dly_sym      (dly_sym),
      .bd_fsyn_dly_valid    (dly_valid),
      .bd_fsyn_dly_cw_start (dly_cw_start),
      .bd_fsyn_dly_cw_off   (dly_cw_off),
      .bd_fsyn_dly_cw_marker(dly_cw_marker)
  );

  always #1 clk = ~clk;

  logic [SYMS*10-1:0] lines[MAX_LINES];
  logic [SYMS*10-1:0] clean[MAX_LINES];
  logic [19:0] flags[MAX_LINES];
  logic [301:0] syn_exp[MAX_CW];
  logic [31:0] syn_line[MAX_CW];
  int nlines;
  int ncw;

  int passed = 0;
  int failed = 0;
  int syn_checks = 0;
  int raw_checks = 0;
  int dly_checks = 0;
  int reset_syn = 0;
  int reset_lines = 0;
  bit offsets_seen[SYMS];

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("FAIL cycle %0d: %s", cyc, what);
    end
  endtask

  // Compare the symbols that the stream defines
  function automatic bit same_from(input logic [SYMS*10-1:0] got, input logic [SYMS*10-1:0] want,
                                   input int from);
    for (int k = from; k < SYMS; k++) if (got[10*k+:10] !== want[10*k+:10]) return 1'b0;
    return 1'b1;
  endfunction

  // Drive one line a cycle from reset release and check every output
  int cyc = -1;
  int next_syn = 0;
  always @(posedge clk) begin
    if (cyc >= 0 && rst_n) begin
      // Syndromes, in order, at their fixed time
      if (next_syn < ncw && cyc == syn_line[next_syn] + SYN_LAT) begin
        check(syn_valid, $sformatf("codeword %0d syndromes missing", next_syn));
        check(syn === syn_exp[next_syn][299:0], $sformatf(
              "codeword %0d syndromes %h want %h", next_syn, syn, syn_exp[next_syn][299:0]));
        check(syn_marker === syn_exp[next_syn][300] && syn_nz === syn_exp[next_syn][301], $sformatf(
              "codeword %0d marker %0d nz %0d", next_syn, syn_marker, syn_nz));
        syn_checks++;
        next_syn++;
      end else begin
        check(!syn_valid, "unexpected syndromes");
      end

      // Raw tap one cycle after the input
      if (cyc >= 1 && cyc - 1 < nlines) begin
        automatic logic [19:0] f = flags[cyc-1];
        check(
            raw_valid === f[0] && raw_cw_start === f[1] && (!f[1] || raw_cw_off === f[8:2]) &&
                  raw_cw_marker === (f[1] && f[9]),
            $sformatf("raw flags of line %0d", cyc - 1));
        check(same_from(raw_sym, clean[cyc-1], int'(f[17:10])), $sformatf(
              "raw symbols of line %0d", cyc - 1));
        raw_checks++;
      end

      // Buffer output exactly D cycles after the input
      if (cyc < D) begin
        check(!dly_valid && !dly_cw_start && !dly_cw_marker, "buffer output before it was written");
      end else if (cyc - D < nlines) begin
        automatic logic [19:0] f = flags[cyc-D];
        check(
            dly_valid === f[0] && dly_cw_start === f[1] && dly_cw_off === f[8:2] && dly_cw_marker === f[9],
            $sformatf("delayed flags of line %0d", cyc - D));
        check(same_from(dly_sym, clean[cyc-D], int'(f[17:10])), $sformatf(
              "delayed symbols of line %0d", cyc - D));
        dly_checks++;
      end
    end

    cyc = cyc + 1;
    if (rst_n && cyc < nlines) begin
      sym <= lines[cyc];
      valid <= flags[cyc][0];
      cw_start <= flags[cyc][1];
      if (flags[cyc][1]) offsets_seen[int'(flags[cyc][8:2])] = 1'b1;
      cw_off <= flags[cyc][8:2];
      cw_marker <= flags[cyc][9];
    end else begin
      sym <= '0;
      valid <= 1'b0;
      cw_start <= 1'b0;
      cw_off <= 7'd0;
      cw_marker <= 1'b0;
    end
    if (!rst_n) begin
      cyc = -1;
      next_syn = 0;
    end
  end

  initial begin
    string dir;
    int fd;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_fsyn: no counts.txt in %s", dir);
    void'($fscanf(fd, "%d %d", nlines, ncw));
    $fclose(fd);
    $readmemh({dir, "/lines.hex"}, lines, 0, nlines - 1);
    $readmemh({dir, "/clean.hex"}, clean, 0, nlines - 1);
    $readmemh({dir, "/flags.hex"}, flags, 0, nlines - 1);
    $readmemh({dir, "/syn.hex"}, syn_exp, 0, ncw - 1);
    $readmemh({dir, "/syn_line.hex"}, syn_line, 0, ncw - 1);
    $display("tb_fsyn: SYMS=%0d, D=%0d, %0d lines, %0d codewords", SYMS, D, nlines, ncw);
    sym = '0;
    valid = 1'b0;
    cw_start = 1'b0;
    cw_off = 7'd0;
    cw_marker = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic, then run the whole stream again from the first cycle after it
    while (cyc < nlines / 2) @(posedge clk);
    $display("tb_fsyn: reset after %0d lines", cyc);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_syn   = syn_checks;
    reset_lines = raw_checks;
    rst_n <= 1'b1;
    while (cyc < WATCHDOG && cyc < nlines + D + 4) begin
      @(posedge clk);
      if (cyc % 500 == 0) $display("tb_fsyn: cycle %0d, %0d codewords checked", cyc, syn_checks);
    end
    check(cyc < WATCHDOG, "watchdog");
    check(offsets_seen.sum() with (int'(item)) == SYMS / 4, $sformatf(
          "%0d of %0d codeword offsets covered", offsets_seen.sum() with (int'(item)), SYMS / 4));
    check(syn_checks == reset_syn + ncw, $sformatf(
          "%0d of %0d codewords checked", syn_checks - reset_syn, ncw));
    check(raw_checks == reset_lines + nlines, $sformatf("%0d raw lines checked", raw_checks));
    $display("tb_fsyn: %0d syndrome sets, %0d raw lines, %0d buffer lines checked", syn_checks,
             raw_checks, dly_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fsyn failed");
    $finish;
  end
endmodule
