// fcor unit testbench

module tb_fcor;
  import bd_top_pkg::bd_obs_open;
  import bd_top_pkg::bd_obs_finish;
  import bd_top_pkg::obs_unpaired;
  import bd_top_pkg::obs_partial;

  parameter integer SYMS = 100;
  parameter integer D = 32;
  parameter integer LSYN = 2;
  parameter integer FKES = 16;
  parameter integer VERDICT = 7;
  localparam integer LW = SYMS * 10;
  localparam integer CW = 544;
  localparam integer MAXCW = 1000;
  localparam integer T0 = 20;
  localparam integer PRINT_MAX = 20;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  reg           fkes_valid;
  reg  [ 159:0] fkes_lambda;
  reg  [ 149:0] fkes_omega;
  reg  [   4:0] fkes_deg;
  reg           fkes_fail;
  reg           syn_valid;
  reg           syn_nz;
  reg  [LW-1:0] dly_sym;
  reg           dly_valid;
  reg           dly_start;
  reg  [   6:0] dly_off;
  reg           dly_marker;
  reg  [LW-1:0] raw_sym;
  reg           raw_valid;
  reg           raw_start;
  reg  [   6:0] raw_off;
  reg           raw_marker;
  reg           cfg_bypass;
  reg  [  31:0] cfg_deg_window;
  reg  [  15:0] cfg_deg_set;
  reg  [  15:0] cfg_deg_clr;
  wire [1027:0] beat;
  wire          beat_valid;
  wire          beat_poison;
  wire          beat_first;
  wire          beat_reseed;
  wire          beat_byp;
  wire [  11:0] beat_age;
  wire          mk_valid;
  wire [   7:0] mk_good;
  wire          uncorr;
  wire          byp_valid;
  wire          byp_bad;
  wire          ev_corr_cw;
  wire          ev_uncorr_cw;
  wire [   4:0] ev_corr_sym;
  wire [  39:0] ev_lane_sym;
  wire          deg_alarm;

  // Syndrome unit outputs, from the testbench or from the real unit
  reg  [LW-1:0] lane_sym;
  reg           lane_valid;
  reg           lane_start;
  reg  [   6:0] lane_off;
  reg           lane_marker;
  wire          f_syn_valid;
  wire          f_syn_nz;
  wire [ 299:0] f_syn;
  wire [LW-1:0] f_dly_sym;
  wire          f_dly_valid;
  wire          f_dly_start;
  wire [   6:0] f_dly_off;
  wire          f_dly_marker;
  wire [LW-1:0] f_raw_sym;
  wire          f_raw_valid;
  wire          f_raw_start;
  wire [   6:0] f_raw_off;
  wire          kes_valid;
  wire [ 159:0] kes_lambda;
  wire [ 149:0] kes_omega;
  wire [   4:0] kes_deg;
  wire          kes_fail;

  // Real syndrome unit and solver, used when the run asks for the chained test
  wire          c_syn_valid;
  wire          c_syn_nz;
  wire [ 299:0] c_syn;
  wire          c_syn_marker;
  wire [LW-1:0] c_dly_sym;
  wire          c_dly_valid;
  wire          c_dly_start;
  wire [   6:0] c_dly_off;
  wire          c_dly_marker;
  wire [LW-1:0] c_raw_sym;
  wire          c_raw_valid;
  wire          c_raw_start;
  wire [   6:0] c_raw_off;
  wire          c_kes_valid;
  wire [ 159:0] c_kes_lambda;
  wire [ 149:0] c_kes_omega;
  wire [   4:0] c_kes_deg;
  wire          c_kes_fail;
  reg           chain;

  bd_fsyn #(
      .SYMS(SYMS)
  ) u_fsyn (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bd_lane_rx_sym       (lane_sym),
      .bd_lane_rx_valid     (lane_valid),
      .bd_lane_rx_cw_start  (lane_start),
      .bd_lane_rx_cw_off    (lane_off),
      .bd_lane_rx_cw_marker (lane_marker),
      .bd_fsyn_syn_valid    (c_syn_valid),
      .bd_fsyn_syn          (c_syn),
      .bd_fsyn_syn_nz       (c_syn_nz),
      .bd_fsyn_syn_marker   (c_syn_marker),
      .bd_fsyn_raw_sym      (c_raw_sym),
      .bd_fsyn_raw_valid    (c_raw_valid),
      .bd_fsyn_raw_cw_start (c_raw_start),
      .bd_fsyn_raw_cw_off   (c_raw_off),
      .bd_fsyn_dly_sym      (c_dly_sym),
      .bd_fsyn_dly_valid    (c_dly_valid),
      .bd_fsyn_dly_cw_start (c_dly_start),
      .bd_fsyn_dly_cw_off   (c_dly_off),
      .bd_fsyn_dly_cw_marker(c_dly_marker)
  );

  bd_fkes #(
      .SYMS(SYMS)
  ) u_fkes (
      .clk              (clk),
      .rst_n            (rst_n),
      .bd_fsyn_syn_valid(c_syn_valid),
      .bd_fsyn_syn      (c_syn),
      .bd_fkes_valid    (c_kes_valid),
      .bd_fkes_lambda   (c_kes_lambda),
      .bd_fkes_omega    (c_kes_omega),
      .bd_fkes_deg      (c_kes_deg),
      .bd_fkes_fail     (c_kes_fail)
  );

  // Select the fcor inputs
  reg [299:0] syn;
  assign f_syn_valid  = chain ? c_syn_valid : syn_valid;
  assign f_syn_nz     = chain ? c_syn_nz : syn_nz;
  assign f_syn        = chain ? c_syn : syn;
  assign f_dly_sym    = chain ? c_dly_sym : dly_sym;
  assign f_dly_valid  = chain ? c_dly_valid : dly_valid;
  assign f_dly_start  = chain ? c_dly_start : dly_start;
  assign f_dly_off    = chain ? c_dly_off : dly_off;
  assign f_dly_marker = chain ? c_dly_marker : dly_marker;
  assign f_raw_sym    = chain ? c_raw_sym : raw_sym;
  assign f_raw_valid  = chain ? c_raw_valid : raw_valid;
  assign f_raw_start  = chain ? c_raw_start : raw_start;
  assign f_raw_off    = chain ? c_raw_off : raw_off;
  assign kes_valid    = chain ? c_kes_valid : fkes_valid;
  assign kes_lambda   = chain ? c_kes_lambda : fkes_lambda;
  assign kes_omega    = chain ? c_kes_omega : fkes_omega;
  assign kes_deg      = chain ? c_kes_deg : fkes_deg;
  assign kes_fail     = chain ? c_kes_fail : fkes_fail;

  bd_fcor #(
      .SYMS(SYMS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bd_fkes_valid         (kes_valid),
      .bd_fkes_lambda        (kes_lambda),
      .bd_fkes_omega         (kes_omega),
      .bd_fkes_deg           (kes_deg),
      .bd_fkes_fail          (kes_fail),
      .bd_fsyn_syn_valid     (f_syn_valid),
      .bd_fsyn_syn_nz        (f_syn_nz),
      .bd_fsyn_dly_sym       (f_dly_sym),
      .bd_fsyn_dly_valid     (f_dly_valid),
      .bd_fsyn_dly_cw_start  (f_dly_start),
      .bd_fsyn_dly_cw_off    (f_dly_off),
      .bd_fsyn_dly_cw_marker (f_dly_marker),
      .bd_fsyn_raw_sym       (f_raw_sym),
      .bd_fsyn_raw_valid     (f_raw_valid),
      .bd_fsyn_raw_cw_start  (f_raw_start),
      .bd_fsyn_raw_cw_off    (f_raw_off),
      .bd_fsyn_raw_cw_marker (raw_marker),
      .bd_lane_rx_stamp_shift(stamp_shift),
      .cfg_bypass            (cfg_bypass),
      .cfg_deg_window        (cfg_deg_window),
      .cfg_deg_set           (cfg_deg_set),
      .cfg_deg_clr           (cfg_deg_clr),
      .bd_fcor_beat          (beat),
      .bd_fcor_beat_valid    (beat_valid),
      .bd_fcor_beat_poison   (beat_poison),
      .bd_fcor_beat_first    (beat_first),
      .bd_fcor_beat_reseed   (beat_reseed),
      .bd_fcor_beat_byp      (beat_byp),
      .bd_fcor_beat_age      (beat_age),
      .bd_fcor_mk_valid      (mk_valid),
      .bd_fcor_mk_good       (mk_good),
      .bd_fcor_uncorr        (uncorr),
      .bd_fcor_byp_valid     (byp_valid),
      .bd_fcor_byp_bad       (byp_bad),
      .bd_fcor_ev_corr_cw    (ev_corr_cw),
      .bd_fcor_ev_uncorr_cw  (ev_uncorr_cw),
      .bd_fcor_ev_corr_sym   (ev_corr_sym),
      .bd_fcor_ev_lane_sym   (ev_lane_sym),
      .bd_fcor_deg_alarm     (deg_alarm)
  );

  // Stimulus from the generator
  int             ncw;
  bit    [5439:0] cw_rx        [MAXCW];
  bit    [1027:0] cw_fix       [MAXCW] [5];
  bit    [1027:0] cw_raw       [MAXCW] [5];
  bit    [ 159:0] cw_lam       [MAXCW];
  bit    [ 149:0] cw_om        [MAXCW];
  bit    [ 299:0] cw_syn       [MAXCW];
  int             cw_marker    [MAXCW];
  int             cw_nz        [MAXCW];
  int             cw_fail      [MAXCW];
  int             cw_deg       [MAXCW];
  int             cw_uncorr    [MAXCW];
  int             cw_ncorr     [MAXCW];
  bit    [  39:0] cw_lanes     [MAXCW];
  bit    [   7:0] cw_mk_cor    [MAXCW];
  bit    [   7:0] cw_mk_raw    [MAXCW];
  int             cw_src_raw   [MAXCW];
  int             cw_pos       [MAXCW];
  int             cw_cut       [MAXCW];

  // Line stream and event times
  int             nlines;
  int             ncyc;
  bit    [LW-1:0] line_sym     [   ];
  bit    [LW-1:0] line_tx      [   ];
  bit             line_start   [   ];
  int             line_off     [   ];
  bit             line_marker  [   ];
  bit             line_valid   [   ];
  int             syn_cw       [   ];
  int             kes_cw       [   ];

  // Expected outputs by cycle
  bit             x_beat       [   ];
  bit    [1027:0] x_data       [   ];
  bit             x_poison     [   ];
  bit             x_first      [   ];
  bit             x_reseed     [   ];
  bit             x_byp        [   ];
  bit    [  11:0] x_age        [   ];
  int             x_who        [   ];
  bit             x_ev         [   ];
  int             x_ev_cw      [   ];
  int             x_done       [   ];
  bit             x_bypv       [   ];
  bit             x_bypb       [   ];
  bit             x_mk         [   ];
  bit    [   7:0] x_mkg        [   ];
  bit             x_cut        [   ];

  int             byp_on;
  bit    [  71:0] stamp_shift;
  int             byp_off;
  int             passed;
  int             failed;
  int             full_cws;
  int             printed;
  int             alarm_sets;
  int             alarm_clears;
  int             cuts;
  string          stim;

  function automatic bit cfg_at(int t);
    return t >= byp_on && t < byp_off;
  endfunction

  function automatic int line_of(int j, int s);
    return (cw_pos[j] + s) / SYMS;
  endfunction

  // Cycles of age added by the arrival of the first bit of a header symbol. Lines place 8 lanes of
  // 12.5 symbols after four symbols whose first half came at bit 120 of the lane word before, and
  // the upper four lane offsets start 5 bits into the word. The lane of the symbol gives a count
  // of cycles and a shift, and a bit below 125 less the shift adds one more cycle.
  function automatic int early_of(int j, int s);
    int pos = (cw_pos[j] + s) % SYMS;
    int lane_offset = (pos - 4) % 8;
    int first_bit = pos < 4 ? 120 : 10 * ((pos - 4) / 8) + (lane_offset >= 4 ? 5 : 0);
    bit [8:0] stamp = stamp_shift[9*(s%8)+:9];
    return (pos < 4 ? 1 : 0) + int'(stamp[8:7]) + (first_bit + int'(stamp[6:0]) < 125 ? 1 : 0);
  endfunction

  task automatic fail_msg(string what);
    failed++;
    if (printed < PRINT_MAX) begin
      $display("FAIL %s", what);
      printed++;
    end
  endtask

  // Read the generator file
  task automatic load();
    int fd;
    int n;
    int j;
    int limit;
    if (!$value$plusargs("max_cw=%d", limit)) limit = MAXCW;
    fd = $fopen(stim, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim);
    ncw = 0;
    while (!$feof(
        fd
    ) && ncw < limit) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %h %h %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          j,
          cw_marker[ncw],
          cw_nz[ncw],
          cw_fail[ncw],
          cw_deg[ncw],
          cw_lam[ncw],
          cw_om[ncw],
          cw_uncorr[ncw],
          cw_ncorr[ncw],
          cw_lanes[ncw],
          cw_mk_cor[ncw],
          cw_mk_raw[ncw],
          cw_rx[ncw],
          cw_fix[ncw][0],
          cw_fix[ncw][1],
          cw_fix[ncw][2],
          cw_fix[ncw][3],
          cw_fix[ncw][4],
          cw_raw[ncw][0],
          cw_raw[ncw][1],
          cw_raw[ncw][2],
          cw_raw[ncw][3],
          cw_raw[ncw][4],
          cw_syn[ncw]
      );
      if (n != 24) break;
      ncw++;
    end
    $fclose(fd);
    $display("tb_fcor: loaded %0d codewords from %s", ncw, stim);
  endtask

  // Place the codewords on the stream
  // A cut ends the stream in the codeword before a marker codeword, as a relock without an RX
  // reset does, and the marker codeword starts after a gap at a new line offset, which is a
  // multiple of 4 as on the line. The cut codeword keeps 1 to all but one of its lines, and
  // the gaps include a single line.
  task automatic place();
    int j;
    int k;
    int pos;
    int first;
    int span;
    int kept;
    int gap;
    int restart;
    pos = 0;
    k   = 0;
    for (j = 0; j < ncw; j++) begin
      cw_pos[j] = pos;
      cw_cut[j] = -1;
      pos += CW;
      if (k < cuts && j + 1 < ncw && j >= 15 && cw_marker[j+1] != 0) begin
        first = line_of(j, 0);
        span = line_of(j, CW - 1) - first;
        kept = 1 + (7 * k) % span;
        gap = k % 5 == 0 ? 1 : k % 5 == 1 ? 3 : k % 5 == 2 ? 2 : k % 5 == 3 ? 12 : 40;
        restart = k % 4 == 3 ? 0 : 4 * ((9 * k + 3) % (SYMS / 4));
        cw_cut[j] = first + kept;
        pos = (first + kept + gap) * SYMS + restart;
        $display("tb_fcor: codeword %0d cut after %0d lines, %0d lines down, next at offset %0d",
                 j, kept, gap, restart);
        k++;
      end
    end
  endtask

  // Build the line stream and the input event times
  task automatic build_stream();
    int i;
    int j;
    int s;
    int c;
    place();
    nlines = line_of(ncw - 1, CW - 1) + 1;
    ncyc = T0 + nlines + D + FKES + 64;
    line_sym = new[nlines];
    line_tx = new[nlines];
    line_start = new[nlines];
    line_off = new[nlines];
    line_marker = new[nlines];
    line_valid = new[nlines];
    for (c = 0; c < nlines; c++) line_valid[c] = 1'b1;
    syn_cw = new[ncyc];
    kes_cw = new[ncyc];
    for (c = 0; c < ncyc; c++) begin
      syn_cw[c] = -1;
      kes_cw[c] = -1;
    end
    for (j = 0; j < ncw; j++) begin
      for (s = 0; s < CW; s++) begin
        i = cw_pos[j] + s;
        if (cw_cut[j] >= 0 && i / SYMS >= cw_cut[j]) break;
        line_sym[i/SYMS][10*(i%SYMS)+:10] = cw_rx[j][10*s+:10];
        line_tx[i/SYMS][10*(i%SYMS)+:10]  = cw_rx[j][10*s+:10] ^ (s >= 96 ? 10'h2D5 : 10'h000);
      end
      c = line_of(j, 0);
      line_start[c] = 1'b1;
      line_off[c] = cw_pos[j] % SYMS;
      line_marker[c] = cw_marker[j] != 0;
      if (cw_cut[j] >= 0) begin
        for (c = cw_cut[j]; c < line_of(j + 1, 0); c++) line_valid[c] = 1'b0;
        continue;
      end
      syn_cw[T0+line_of(j, CW-1)+LSYN] = j;
      kes_cw[T0+line_of(j, CW-1)+LSYN+FKES] = j;
    end
  endtask

  // Place a beat in the expected schedule
  task automatic expect_beat(int t, bit [1027:0] data, bit poison, bit first, bit reseed, bit byp,
                             bit [11:0] age, int who);
    if (x_beat[t]) $fatal(1, "model places two beats in cycle %0d", t);
    x_beat[t] = 1'b1;
    x_data[t] = data;
    x_poison[t] = poison;
    x_first[t] = first;
    x_reseed[t] = reseed;
    x_byp[t] = byp;
    x_age[t] = age;
    x_who[t] = who;
  endtask

  // Mark the cycles between the neighbours of a cut codeword
  // The beats of a cut codeword have no verdict, so any of them must be poisoned, and whether
  // they are sent is left open.
  task automatic cut_window(int j);
    int from;
    int to;
    if (j == 0 || byp_on < ncyc) $fatal(1, "a cut needs a codeword before it and no bypass");
    from = T0 + line_of(j - 1, (1028 * 4 + 1027) / 10) + D + 3;
    to   = T0 + line_of(j + 1, 1027 / 10) + D + 2;
    for (int t = from; t < to; t++) x_cut[t] = 1'b1;
  endtask

  // Work out every expected output from the codewords and the mode schedule
  task automatic build_expect();
    int j;
    int b;
    int q;
    int t;
    int r;
    int mode;
    int last_line;
    int tin;
    int sw_count;
    int sw_dir[$];
    int sw_cycle[$];
    int sw_cw[$];
    int next_sw;
    bit keep;
    bit [11:0] age;
    x_beat = new[ncyc];
    x_data = new[ncyc];
    x_poison = new[ncyc];
    x_first = new[ncyc];
    x_reseed = new[ncyc];
    x_byp = new[ncyc];
    x_age = new[ncyc];
    x_who = new[ncyc];
    x_ev = new[ncyc];
    x_ev_cw = new[ncyc];
    x_done = new[ncyc];
    for (t = 0; t < ncyc; t++) x_done[t] = -1;
    x_bypv = new[ncyc];
    x_bypb = new[ncyc];
    x_mk   = new[ncyc];
    x_mkg  = new[ncyc];
    x_cut  = new[ncyc];

    // Mode of each codeword, switching only on markers
    mode   = 0;
    for (j = 0; j < ncw; j++) begin
      r = T0 + line_of(j, 0) + 1;
      if (cw_marker[j] != 0 && int'(cfg_at(r)) != mode) begin
        mode = int'(cfg_at(r));
        sw_dir.push_back(mode);
        sw_cycle.push_back(r);
        sw_cw.push_back(j);
        $display("tb_fcor: mode %0d from codeword %0d (raw start cycle %0d)", mode, j, r);
      end
      cw_src_raw[j] = mode;
    end
    sw_count = sw_dir.size();

    // Beats, dropped where the normal path overlaps a later switch
    next_sw  = 0;
    for (j = 0; j < ncw; j++) begin
      while (next_sw < sw_count && sw_cw[next_sw] <= j) next_sw++;
      if (cw_cut[j] >= 0) begin
        cut_window(j);
        continue;
      end
      for (b = 0; b < 5; b++) begin
        last_line = line_of(j, (1028 * b + 1027) / 10);
        tin = cw_src_raw[j] != 0 ? T0 + last_line + 1 : T0 + last_line + D;
        keep = 1'b1;
        if (next_sw < sw_count) begin
          if (cw_src_raw[j] != 0) keep = tin <= sw_cycle[next_sw];
          else keep = tin < sw_cycle[next_sw];
        end
        if (!keep) continue;
        if (b == 4) full_cws++;
        for (q = 0; q < 4; q++) begin
          age[3*q+:3] = 3'(last_line - line_of(j, (1028 * b + 257 * q) / 10) +
                           early_of(j, (1028 * b + 257 * q) / 10));
        end
        t = tin + 2;
        if (cw_marker[j] != 0 && b == 0) begin
          x_mk[t+1] = 1'b1;
          if (cw_src_raw[j] != 0) x_mkg[t+1] = cw_mk_raw[j];
          else x_mkg[t+1] = cw_uncorr[j] != 0 ? 8'd0 : cw_mk_cor[j];
          continue;
        end
        if (cw_src_raw[j] != 0) begin
          expect_beat(t, cw_raw[j][b], 1'b0, b == (cw_marker[j] != 0 ? 1 : 0),
                      cw_marker[j] != 0 && b == 1, 1'b1, age, j * 8 + b);
        end else begin
          expect_beat(t, cw_fix[j][b], cw_uncorr[j] != 0, b == (cw_marker[j] != 0 ? 1 : 0),
                      cw_marker[j] != 0 && b == 1, 1'b0, age, j * 8 + b);
        end
      end

      // Verdict paths, with the internal verdict of every codeword at its fixed latency
      x_done[T0+line_of(j, CW-1)+LSYN+FKES+VERDICT] = j;
      if (cw_src_raw[j] != 0) begin
        t = T0 + line_of(j, CW - 1) + LSYN;
        x_bypv[t] = 1'b1;
        x_bypb[t] = cw_nz[j] != 0;
      end else begin
        t = T0 + line_of(j, CW - 1) + LSYN + FKES + VERDICT;
        x_ev[t] = 1'b1;
        x_ev_cw[t] = j;
      end
    end

    // One poisoned beat in place of the dropped ones at each switch into bypass
    for (int k = 0; k < sw_count; k++) begin
      if (sw_dir[k] == 0) continue;
      t = sw_cycle[k] + 2;
      if (x_beat[t]) t++;
      expect_beat(t, '0, 1'b1, 1'b0, 1'b0, 1'b0, 12'd0, -1);
    end
    for (t = 0; t < ncyc; t++) begin
      if (x_cut[t] && (x_beat[t] || x_mk[t]))
        $fatal(1, "cut window overlaps a beat in cycle %0d", t);
    end
  endtask

  // Drive the inputs of cycle t
  task automatic drive(int t);
    int c;
    int j;
    c = t - T0;
    lane_valid = c >= 0 && c < nlines && line_valid[c];
    lane_sym = lane_valid ? line_tx[c] : '0;
    lane_start = lane_valid && line_start[c];
    lane_off = lane_valid ? 7'(line_off[c]) : 7'd0;
    lane_marker = lane_valid && line_marker[c];
    c = t - T0 - 1;
    raw_valid = c >= 0 && c < nlines && line_valid[c];
    raw_sym = raw_valid ? line_sym[c] : '0;
    raw_start = raw_valid && line_start[c];
    raw_off = raw_valid ? 7'(line_off[c]) : 7'd0;
    raw_marker = raw_valid && line_marker[c];
    c = t - T0 - D;
    dly_valid = c >= 0 && c < nlines && line_valid[c];
    dly_sym = dly_valid ? line_sym[c] : '0;
    dly_start = dly_valid && line_start[c];
    dly_off = dly_valid ? 7'(line_off[c]) : 7'd0;
    dly_marker = dly_valid && line_marker[c];
    j = syn_cw[t];
    syn_valid = j >= 0;
    syn_nz = j >= 0 && cw_nz[j] != 0;
    syn = j >= 0 ? cw_syn[j] : '0;
    j = kes_cw[t];
    fkes_valid = j >= 0;
    fkes_lambda = j >= 0 ? cw_lam[j] : '0;
    fkes_omega = j >= 0 ? cw_om[j] : '0;
    fkes_deg = j >= 0 ? 5'(cw_deg[j]) : 5'd0;
    fkes_fail = j >= 0 && cw_fail[j] != 0;
    cfg_bypass = cfg_at(t);
  endtask

  // Degraded alarm reference
  bit [31:0] m_count;
  bit [31:0] m_cfg;
  bit [31:0] m_last;
  bit        m_on;
  int        m_sum;
  bit        m_alarm;

  task automatic alarm_step(int ev);
    int total;
    bit was;
    was = m_alarm;
    if (!m_on) begin
      m_count = 0;
      m_sum   = 0;
      m_alarm = 0;
    end else begin
      total = m_sum + ev;
      if (total > 65536) total = 65536;
      if (total > int'(cfg_deg_set)) m_alarm = 1;
      else if (m_count == m_last && total < int'(cfg_deg_clr)) m_alarm = 0;
      if (m_count == m_last) begin
        m_count = 0;
        m_sum   = 0;
      end else begin
        m_count++;
        m_sum = total;
      end
    end
    m_last = m_cfg - 1;
    m_on   = m_cfg != 0;
    m_cfg  = cfg_deg_window;
    if (!was && m_alarm) alarm_sets++;
    if (was && !m_alarm) alarm_clears++;
  endtask

  // Compare the outputs of cycle t
  task automatic check(int t);
    int j;
    bit [4:0] sym;
    bit [39:0] lanes;
    if (x_cut[t]) begin
      if (beat_valid === 1'b1 && beat_poison !== 1'b1) begin
        fail_msg($sformatf("cycle %0d beat of a cut codeword not poisoned", t));
      end else if (beat_valid === 1'b1) begin
        passed++;
      end
    end else if (beat_valid !== x_beat[t]) begin
      fail_msg($sformatf(
               "cycle %0d beat_valid %b expected %b (cw %0d beat %0d)",
               t,
               beat_valid,
               x_beat[t],
               x_who[t] / 8,
               x_who[t] % 8
               ));
    end else if (x_beat[t]) begin
      if (beat_poison !== x_poison[t] || beat_first !== x_first[t] || beat_reseed !== x_reseed[t] ||
          beat_byp !== x_byp[t] || beat_age !== x_age[t]) begin
        fail_msg($sformatf(
                 "cycle %0d cw %0d beat %0d flags p%b f%b r%b b%b a%h expected p%b f%b r%b b%b a%h",
                 t,
                 x_who[t] / 8,
                 x_who[t] % 8,
                 beat_poison,
                 beat_first,
                 beat_reseed,
                 beat_byp,
                 beat_age,
                 x_poison[t],
                 x_first[t],
                 x_reseed[t],
                 x_byp[t],
                 x_age[t]
                 ));
      end else if (beat !== x_data[t]) begin
        fail_msg($sformatf("cycle %0d cw %0d beat %0d data mismatch", t, x_who[t] / 8, x_who[t] % 8
                 ));
      end else begin
        passed++;
      end
    end

    // Verdict events
    j = x_ev[t] ? x_ev_cw[t] : -1;
    sym = (j >= 0 && cw_uncorr[j] == 0) ? 5'(cw_ncorr[j]) : 5'd0;
    lanes = (j >= 0 && cw_uncorr[j] == 0) ? cw_lanes[j] : 40'd0;
    if (uncorr !== (j >= 0 && cw_uncorr[j] != 0) ||
        ev_uncorr_cw !== (j >= 0 && cw_uncorr[j] != 0) ||
        ev_corr_cw !== (j >= 0 && cw_uncorr[j] == 0 && cw_ncorr[j] != 0) ||
        ev_corr_sym !== sym || ev_lane_sym !== lanes) begin
      fail_msg($sformatf(
               "cycle %0d verdict of cw %0d: uncorr %b corr_cw %b sym %0d lanes %h, expected sym %0d lanes %h",
               t,
               j,
               uncorr,
               ev_corr_cw,
               ev_corr_sym,
               ev_lane_sym,
               sym,
               lanes
               ));
    end else if (j >= 0) begin
      passed++;
    end

    // Internal verdict of every codeword, clean ones too
    if (dut.u_forney.bd_fcor_fy_done !== (x_done[t] >= 0)) begin
      fail_msg($sformatf(
               "cycle %0d verdict done %b expected for cw %0d",
               t,
               dut.u_forney.bd_fcor_fy_done,
               x_done[t]
               ));
    end else if (x_done[t] >= 0) begin
      passed++;
    end

    // Bypass verdicts of the real syndrome unit, which change on the clock like the other outputs
    if (chain) check_byp(t);

    // Marker verdicts
    if (mk_valid !== x_mk[t] || (x_mk[t] && mk_good !== x_mkg[t])) begin
      fail_msg(
          $sformatf(
          "cycle %0d mk_valid %b good %h expected %b %h", t, mk_valid, mk_good, x_mk[t], x_mkg[t]));
    end else if (x_mk[t]) begin
      passed++;
    end

    // Degraded alarm
    if (deg_alarm !== m_alarm) begin
      fail_msg($sformatf("cycle %0d deg_alarm %b expected %b", t, deg_alarm, m_alarm));
    end
    alarm_step(int'(sym));
  endtask

  // The bypass verdict is unregistered, so it is checked against the inputs of its own cycle
  task automatic check_byp(int t);
    if (byp_valid !== x_bypv[t] || byp_bad !== x_bypb[t]) begin
      fail_msg($sformatf(
               "cycle %0d byp_valid %b bad %b expected %b %b",
               t,
               byp_valid,
               byp_bad,
               x_bypv[t],
               x_bypb[t]
               ));
    end else if (x_bypv[t]) begin
      passed++;
    end
  endtask

  // Compare a line of the real syndrome unit with the model
  // Symbols ahead of the codeword that restarts the stream after a cut, and those after the last
  // codeword, belong to no codeword and the syndrome unit unmasks them by the position of the
  // one before, so they are skipped.
  function automatic bit same_line(bit [LW-1:0] got, bit [LW-1:0] want, int c);
    int from;
    int to;
    from = c > 0 && !line_valid[c-1] ? line_off[c] : 0;
    to   = c == nlines - 1 ? (cw_pos[ncw-1] + CW - 1) % SYMS + 1 : SYMS;
    for (int k = from; k < to; k++) if (got[10*k+:10] != want[10*k+:10]) return 1'b0;
    return 1'b1;
  endfunction

  // Hold the real syndrome unit to the specified timing the model uses
  task automatic check_chain(int t);
    if (c_syn_valid !== syn_valid || (syn_valid && c_syn_nz !== syn_nz) ||
        c_raw_start !== raw_start || c_dly_start !== dly_start ||
        (dly_valid && !same_line(
            c_dly_sym, dly_sym, t - T0 - D
        )) || (raw_valid && !same_line(
            c_raw_sym, raw_sym, t - T0 - 1
        ))) begin
      fail_msg($sformatf("cycle %0d bd_fsyn outputs differ from the specified timing", t));
    end else if (syn_valid) begin
      passed++;
    end
  endtask

  // Reedsolo verdicts on every decoded codeword that the observer paired
  task automatic check_reedsolo();
    int checked;
    int sent;
    int mismatches;
    int unpaired;
    mismatches = bd_obs_finish(300, checked, sent);
    unpaired   = obs_unpaired[0] + obs_unpaired[1];
    $display(
        "tb_fcor: rs check: %0d of %0d whole codewords sent, %0d checked, %0d mismatches, %0d unpaired, %0d partial",
        sent, full_cws, checked, mismatches, unpaired, obs_partial[0] + obs_partial[1]);
    if (mismatches != 0 || checked != sent) fail_msg("decoder verdicts disagree with reedsolo");
    else passed++;
    if (sent == 0 || unpaired * 20 > sent) fail_msg("too few codewords reached the reedsolo check");
    else passed++;
  endtask

  initial begin : l_main
    int t;
    int rs_port;
    int want_sets;
    int want_clears;
    int shift_all;
    int shift_seed;
    if (!$value$plusargs("stim=%s", stim)) $fatal(1, "missing +stim=");
    if (!$value$plusargs("rs_port=%d", rs_port))
      $fatal(1, "missing +rs_port=, the reedsolo check cannot run");
    if (bd_obs_open(rs_port) != 0)
      $fatal(1, "cannot reach the reedsolo server on port %0d", rs_port);
    chain = $test$plusargs("chain");
    if (!$value$plusargs("byp_on=%d", byp_on)) byp_on = 1 << 30;
    if (!$value$plusargs("late_shift=%d", shift_all)) shift_all = 125;
    for (int l = 0; l < 8; l++) stamp_shift[9*l+:9] = {2'd1, 7'(shift_all)};
    if ($value$plusargs("stamp_seed=%d", shift_seed)) begin
      void'($urandom(shift_seed));
      for (int l = 0; l < 8; l++)
      stamp_shift[9*l+:9] = {2'($urandom_range(2)), 7'($urandom_range(125, 1))};
    end
    $display("tb_fcor: lane stamp shifts %h", stamp_shift);
    if (!$value$plusargs("byp_off=%d", byp_off)) byp_off = 1 << 30;
    if (!$value$plusargs("deg_window=%d", cfg_deg_window)) cfg_deg_window = 0;
    if (!$value$plusargs("deg_set=%d", cfg_deg_set)) cfg_deg_set = 16'hFFFF;
    if (!$value$plusargs("deg_clr=%d", cfg_deg_clr)) cfg_deg_clr = 16'd0;
    if (!$value$plusargs("alarm_sets=%d", want_sets)) want_sets = -1;
    if (!$value$plusargs("alarm_clears=%d", want_clears)) want_clears = -1;
    if (!$value$plusargs("cuts=%d", cuts)) cuts = 0;
    $display(
        "tb_fcor: %0d symbols a cycle, buffer delay %0d, solver %0d, verdict %0d cycles after it",
        SYMS, D, FKES, VERDICT);
    load();
    build_stream();
    build_expect();
    passed = 0;
    failed = 0;
    printed = 0;
    m_count = 0;
    m_sum = 0;
    m_alarm = 0;
    m_cfg = cfg_deg_window;
    m_on = 1'b0;
    m_last = 32'hFFFF_FFFF;
    drive(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (t = 0; t < ncyc; t++) begin
      @(negedge clk);
      check(t);
      drive(t);
      if (chain) begin
        check_chain(t);
      end else begin
        #0.1;
        check_byp(t);
      end
      if (t % 1000 == 0)
        $display("tb_fcor: cycle %0d of %0d, %0d passed, %0d failed", t, ncyc, passed, failed);
    end
    $display("tb_fcor: alarm set %0d times, cleared %0d times", alarm_sets, alarm_clears);
    if (want_sets >= 0 && alarm_sets != want_sets) fail_msg("alarm set count");
    else if (want_sets >= 0) passed++;
    if (want_clears >= 0 && alarm_clears != want_clears) fail_msg("alarm clear count");
    else if (want_clears >= 0) passed++;
    check_reedsolo();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fcor failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * 200000);
    $fatal(1, "tb_fcor watchdog expired");
  end

endmodule
