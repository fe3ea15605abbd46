// fcor RX stamps behind the lane unit

module tb_fcor_stamp;

  // Shared constants, for the path delay that the MAC takes off a stamp
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_lane.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SYMS = 100;
  localparam integer LANES = 8;
  localparam integer LW = 125;
  localparam integer CW = 544;
  localparam integer SHARE = 680;
  localparam integer MAXCW = 400;
  localparam integer START = 12;
  localparam integer MK_LOG2 = 3;
  localparam integer PRINT_MAX = 20;

  // Cycles from the lane word that holds a bit to the fcor beat, with no age
  localparam integer PATH = BD_LANE_RX_LAT + BD_FCOR_AGE_BASE;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg rst_tx_n = 1'b0;
  always #1 clk = ~clk;

  // Lane unit
  reg  [ 999:0] lane_rx;
  wire [ 999:0] lane_tx;
  wire [ 999:0] rx_sym;
  wire          rx_valid;
  wire          rx_cw_start;
  wire [   6:0] rx_cw_off;
  wire          rx_cw_marker;
  wire [  71:0] stamp_shift;
  wire [   7:0] rx_lock;
  wire          rx_align;
  wire [  23:0] rx_map;
  wire [   5:0] rx_skew;
  wire          rx_skew_err;
  wire [   7:0] ev_bad_mk;
  wire [   7:0] ev_bip_err;
  wire [  63:0] ev_prbs_err;
  wire [   7:0] prbs_lock;
  wire          lane_req;
  wire          lane_req_reseed;
  wire          lane_mk_debt;
  wire [1027:0] lane_beat;
  wire          lane_beat_valid;
  wire          lane_beat_marker;
  wire [   3:0] lane_beat_mark;
  wire [   4:0] ev_inj_sym;

  // Decoder
  wire          syn_valid;
  wire [ 299:0] syn;
  wire          syn_nz;
  wire          syn_marker;
  wire [ 999:0] raw_sym;
  wire          raw_valid;
  wire          raw_start;
  wire [   6:0] raw_off;
  wire          raw_marker;
  wire [ 999:0] dly_sym;
  wire          dly_valid;
  wire          dly_start;
  wire [   6:0] dly_off;
  wire          dly_marker;
  wire          kes_valid;
  wire [ 159:0] kes_lambda;
  wire [ 149:0] kes_omega;
  wire [   4:0] kes_deg;
  wire          kes_fail;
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

  // The TX half is held in reset, the lanes come from the testbench
  bd_lane u_lane (
      .clk_core              (clk),
      .rst_core_n            (rst_tx_n),
      .clk_rx                (clk),
      .rst_rx_n              (rst_n),
      .bd_fenc_req           (1'b0),
      .bd_fenc_req_first     (1'b0),
      .bd_pcs_tx_beat        (1028'd0),
      .bd_pcs_tx_beat_mark   (4'd0),
      .bd_lane_req           (lane_req),
      .bd_lane_req_reseed    (lane_req_reseed),
      .bd_lane_mk_debt       (lane_mk_debt),
      .bd_lane_tx_beat       (lane_beat),
      .bd_lane_tx_beat_valid (lane_beat_valid),
      .bd_lane_tx_beat_marker(lane_beat_marker),
      .bd_lane_tx_beat_mark  (lane_beat_mark),
      .bd_fenc_sym           (1000'd0),
      .bd_fenc_cw_start      (1'b0),
      .bd_fenc_cw_off        (7'd0),
      .bd_fenc_cw_marker     (1'b0),
      .lane_tx               (lane_tx),
      .bd_lane_ev_inj_sym    (ev_inj_sym),
      .cfg_mk_period_log2    (4'(MK_LOG2)),
      .cfg_prbs_tx_en        (1'b0),
      .cfg_inj_en            (1'b0),
      .cfg_inj_count         (5'd0),
      .cfg_inj_mode          (2'd0),
      .cfg_inj_lane          (3'd0),
      .cfg_inj_period        (16'd0),
      .cfg_inj_seed          (16'd0),
      .lane_rx               (lane_rx),
      .bd_fcor_mk_valid      (mk_valid),
      .bd_fcor_mk_good       (mk_good),
      .bd_lane_rx_sym        (rx_sym),
      .bd_lane_rx_valid      (rx_valid),
      .bd_lane_rx_cw_start   (rx_cw_start),
      .bd_lane_rx_cw_off     (rx_cw_off),
      .bd_lane_rx_cw_marker  (rx_cw_marker),
      .bd_lane_rx_stamp_shift(stamp_shift),
      .bd_lane_rx_lock       (rx_lock),
      .bd_lane_rx_align      (rx_align),
      .bd_lane_rx_map        (rx_map),
      .bd_lane_rx_skew       (rx_skew),
      .bd_lane_rx_skew_err   (rx_skew_err),
      .bd_lane_ev_bad_mk     (ev_bad_mk),
      .bd_lane_ev_bip_err    (ev_bip_err),
      .bd_lane_ev_prbs_err   (ev_prbs_err),
      .bd_lane_prbs_lock     (prbs_lock),
      .cfg_rx_mk_period_log2 (4'(MK_LOG2)),
      .cfg_lock_good         (4'd2),
      .cfg_lock_bad          (4'd4),
      .cfg_prbs_rx_en        (1'b0)
  );

  bd_fsyn #(
      .SYMS(SYMS)
  ) u_fsyn (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bd_lane_rx_sym       (rx_sym),
      .bd_lane_rx_valid     (rx_valid),
      .bd_lane_rx_cw_start  (rx_cw_start),
      .bd_lane_rx_cw_off    (rx_cw_off),
      .bd_lane_rx_cw_marker (rx_cw_marker),
      .bd_fsyn_syn_valid    (syn_valid),
      .bd_fsyn_syn          (syn),
      .bd_fsyn_syn_nz       (syn_nz),
      .bd_fsyn_syn_marker   (syn_marker),
      .bd_fsyn_raw_sym      (raw_sym),
      .bd_fsyn_raw_valid    (raw_valid),
      .bd_fsyn_raw_cw_start (raw_start),
      .bd_fsyn_raw_cw_off   (raw_off),
      .bd_fsyn_raw_cw_marker(raw_marker),
      .bd_fsyn_dly_sym      (dly_sym),
      .bd_fsyn_dly_valid    (dly_valid),
      .bd_fsyn_dly_cw_start (dly_start),
      .bd_fsyn_dly_cw_off   (dly_off),
      .bd_fsyn_dly_cw_marker(dly_marker)
  );

  bd_fkes #(
      .SYMS(SYMS)
  ) u_fkes (
      .clk              (clk),
      .rst_n            (rst_n),
      .bd_fsyn_syn_valid(syn_valid),
      .bd_fsyn_syn      (syn),
      .bd_fkes_valid    (kes_valid),
      .bd_fkes_lambda   (kes_lambda),
      .bd_fkes_omega    (kes_omega),
      .bd_fkes_deg      (kes_deg),
      .bd_fkes_fail     (kes_fail)
  );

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
      .bd_fsyn_syn_valid     (syn_valid),
      .bd_fsyn_syn_nz        (syn_nz),
      .bd_fsyn_dly_sym       (dly_sym),
      .bd_fsyn_dly_valid     (dly_valid),
      .bd_fsyn_dly_cw_start  (dly_start),
      .bd_fsyn_dly_cw_off    (dly_off),
      .bd_fsyn_dly_cw_marker (dly_marker),
      .bd_fsyn_raw_sym       (raw_sym),
      .bd_fsyn_raw_valid     (raw_valid),
      .bd_fsyn_raw_cw_start  (raw_start),
      .bd_fsyn_raw_cw_off    (raw_off),
      .bd_fsyn_raw_cw_marker (raw_marker),
      .bd_lane_rx_stamp_shift(stamp_shift),
      .cfg_bypass            (1'b0),
      .cfg_deg_window        (32'd0),
      .cfg_deg_set           (16'hFFFF),
      .cfg_deg_clr           (16'd0),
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

  // Codewords from the generator
  int ncw;
  bit [5439:0] cw_rx[MAXCW];
  bit [1027:0] cw_fix[MAXCW][5];
  int beat_of[longint];

  // Lanes as the partner and the line give them
  string lanes;
  int base[LANES];
  int latest_base = 0;
  int perm[LANES];
  int cycles_late[LANES];
  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int printed = 0;
  int beats = 0;
  int split = 0;
  int lane_split[LANES];

  task automatic fail_msg(string what);
    failed++;
    if (printed < PRINT_MAX) begin
      $display("FAIL %s", what);
      printed++;
    end
  endtask

  // Read the generator file, keeping the received symbols and the corrected beats
  task automatic load(string stim);
    int fd;
    int n;
    int j;
    int d[6];
    bit [159:0] lam;
    bit [149:0] om;
    bit [39:0] lanes_err;
    bit [7:0] mk_cor;
    bit [7:0] mk_raw;
    bit [1027:0] raw[5];
    bit [299:0] synd;
    fd = $fopen(stim, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim);
    ncw = 0;
    while (!$feof(
        fd
    ) && ncw < MAXCW) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %h %h %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          j,
          d[0],
          d[1],
          d[2],
          d[3],
          lam,
          om,
          d[4],
          d[5],
          lanes_err,
          mk_cor,
          mk_raw,
          cw_rx[ncw],
          cw_fix[ncw][0],
          cw_fix[ncw][1],
          cw_fix[ncw][2],
          cw_fix[ncw][3],
          cw_fix[ncw][4],
          raw[0],
          raw[1],
          raw[2],
          raw[3],
          raw[4],
          synd
      );
      if (n != 24) break;
      if (d[4] != 0) $fatal(1, "codeword %0d is uncorrectable, the stamp case needs every beat", j);
      for (int b = 0; b < 5; b++) beat_of[longint'(cw_fix[ncw][b][63:0])] = 5 * ncw + b;
      ncw++;
    end
    $fclose(fd);
    $display("tb_fcor_stamp: loaded %0d codewords from %s", ncw, stim);
  endtask

  // Give each logical lane its start bit on the raw lanes and each physical lane its logical lane
  // In phase every lane starts its share at the same bit, as the own pattern starts lanes 4 to 7
  // five bits later, and the random phase starts each lane up to 120 bits later. Whole cycles of
  // skew come on top.
  task automatic shape(int first, int skew_max);
    int latest = 0;
    int k;
    int swap;
    for (int l = 0; l < LANES; l++) begin
      int offset = 0;
      if (lanes == "own") offset = l >= 4 ? 5 : 0;
      else if (lanes == "phase") offset = $urandom_range(120);
      else if (lanes != "inphase") $fatal(1, "unknown lane pattern %s", lanes);
      base[l] = first + offset + LW * $urandom_range(skew_max);
      perm[l] = l;
      if (base[l] > latest) latest = base[l];
    end
    for (int l = LANES - 1; l > 0; l--) begin
      k = $urandom_range(l);
      swap = perm[l];
      perm[l] = perm[k];
      perm[k] = swap;
    end
    latest_base = latest;

    // Skew of each lane on the latest, to the nearest whole cycle
    for (int l = 0; l < LANES; l++) cycles_late[l] = (latest - base[l] + LW / 2) / LW;
    $display("tb_fcor_stamp: lanes %s, start bits %p, physical lanes %p, skew cycles %p", lanes,
             base, perm, cycles_late);
  endtask

  // Bit of a logical lane at a raw bit index, zero outside the stream
  function automatic bit lane_bit(int l, longint index);
    longint p = index - base[l];
    int j;
    int t;
    int s;
    bit [9:0] v;
    if (p < 0) return 1'b0;
    j = int'(p / SHARE);
    if (j >= ncw) return 1'b0;
    t = int'(p % SHARE);
    s = 8 * (t / 10) + l;
    v = cw_rx[j][10*s+:10] ^ (s >= 96 ? 10'h2D5 : 10'h000);
    return v[t%10];
  endfunction

  // Cycle of the stamp of a header symbol, by the rule of the time stamps
  // The lane word that holds the symbol's first bit decides, moved on by the lane's skew in
  // whole cycles, so that a stamp is taken as on the latest lane.
  function automatic int stamp_cycle(int j, int s, output bit straddle);
    int l = s % 8;
    longint first = longint'(base[l]) + SHARE * j + 10 * (s / 8);
    straddle = (first % LW) > LW - 10;
    return START + int'(first / LW) + cycles_late[l];
  endfunction

  // Check the four block ages of a beat
  task automatic check_beat();
    int id;
    int j;
    int b;
    if (!beat_of.exists(longint'(beat[63:0])) || beat_poison !== 1'b0) begin
      fail_msg($sformatf(
               "cycle %0d beat matches no codeword or is poisoned (p%b)", cycle, beat_poison));
      return;
    end
    id = beat_of[longint'(beat[63:0])];
    j  = id / 5;
    b  = id % 5;
    if (beat !== cw_fix[j][b]) begin
      fail_msg($sformatf("cycle %0d cw %0d beat %0d data mismatch", cycle, j, b));
      return;
    end
    beats++;
    for (int q = 0; q < 4; q++) begin
      int s = (1028 * b + 257 * q) / 10;
      bit straddle;
      int want = stamp_cycle(j, s, straddle);
      int got = cycle - PATH - int'(beat_age[3*q+:3]);
      split += int'(straddle);
      if (straddle) lane_split[s%8]++;
      if (got != want) begin
        string where = straddle ? ", split across lane words" : "";
        fail_msg($sformatf(
                 "cycle %0d cw %0d beat %0d block %0d (symbol %0d, lane %0d%s): stamp cycle %0d, rule %0d",
                 cycle,
                 j,
                 b,
                 q,
                 s,
                 s % 8,
                 where,
                 got,
                 want
                 ));
      end else begin
        passed++;
      end
    end
  endtask

  // Drive the raw lanes, lane word n of the stream in cycle START + n
  always @(posedge clk) begin
    bit [999:0] word;
    cycle = cycle + 1;
    for (int p = 0; p < LANES; p++) begin
      for (int i = 0; i < LW; i++) begin
        word[LW*p+i] = lane_bit(perm[p], longint'(LW) * (cycle - START) + i);
      end
    end
    lane_rx <= word;
  end

  initial begin : l_main
    string stim;
    int seed;
    int skew_max;
    int first;
    int min_blocks;
    int align_at;
    if (!$value$plusargs("stim=%s", stim)) $fatal(1, "missing +stim=");
    if (!$value$plusargs("lanes=%s", lanes)) lanes = "inphase";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("skew=%d", skew_max)) skew_max = 0;
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("min_blocks=%d", min_blocks)) min_blocks = 1000;
    void'($urandom(seed));
    load(stim);
    shape(first, skew_max);
    lane_rx = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    align_at = -1;
    // Stop before the beats of the empty line that follows the last codeword
    while (cycle < START + (latest_base + SHARE * (ncw - 1)) / LW + PATH + 2) begin
      @(negedge clk);
      if (align_at < 0 && rx_align) begin
        align_at = cycle;
        $display("tb_fcor_stamp: lanes aligned in cycle %0d, skew %0d cycles, lane map %06h",
                 cycle, rx_skew, rx_map);
      end
      if (beat_valid === 1'b1) check_beat();
      if (cycle % 500 == 0)
        $display(
            "tb_fcor_stamp: cycle %0d, %0d beats, %0d passed, %0d failed",
            cycle,
            beats,
            passed,
            failed
        );
    end

    // Hold the case to enough blocks and to header symbols split across lane words
    $display("tb_fcor_stamp: checked %0d beats, %0d headers split across lane words, by lane %p",
             beats, split, lane_split);
    if (align_at < 0) fail_msg("lanes never aligned");
    if (passed + failed < min_blocks)
      fail_msg($sformatf("only %0d blocks checked, %0d wanted", passed + failed, min_blocks));
    if (split == 0) fail_msg("no header symbol split across lane words");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fcor_stamp failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * 20000);
    $fatal(1, "tb_fcor_stamp watchdog expired");
  end

endmodule
