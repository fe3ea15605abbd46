// Lane unit testbench

`timescale 1ns / 1ps

module tb_lane;

  // Candidate list and delay FIFO of the design, narrower in the reduced build
  parameter int TRACKS = 64;
  parameter int FIFO_DEPTH = 32;

  localparam int LANES = 8;
  localparam int LW = 125;
  localparam int CW = 544;
  localparam int MSG = 514;
  localparam int LEAD = 12;
  localparam int HIST = 1 << 18;
  localparam int VERDICT_DLY = 30;
  localparam logic [63:0] MK_FIXED = 64'hA5F0_3C96_E14B_7D28;

  // Clock, resets and watchdog
  logic clk = 1'b0;
  logic rst_tx_n = 1'b0;
  logic rst_rx_n = 1'b0;
  always #1 clk = ~clk;

  longint          cycle = 0;
  longint          test_cycles = 0;
  longint          test_limit = 0;
  int              passed = 0;
  int              failed = 0;
  string           test_name = "";

  // TX instance inputs and outputs
  logic            fenc_req;
  logic            fenc_req_first;
  logic   [1027:0] pcs_beat;
  logic   [   3:0] pcs_beat_mark;
  logic   [ 999:0] fenc_sym;
  logic            fenc_cw_start;
  logic   [   6:0] fenc_cw_off;
  logic            fenc_cw_marker;
  logic   [   3:0] cfg_mk_log2;
  logic            cfg_prbs_tx;
  logic            cfg_inj_en;
  logic   [   4:0] cfg_inj_count;
  logic   [   1:0] cfg_inj_mode;
  logic   [   2:0] cfg_inj_lane;
  logic   [  15:0] cfg_inj_period;
  logic   [  15:0] cfg_inj_seed;
  wire             lane_req;
  wire             lane_req_reseed;
  wire             lane_mk_debt;
  wire    [1027:0] lane_beat;
  wire             lane_beat_valid;
  wire             lane_beat_marker;
  wire    [   3:0] lane_beat_mark;
  wire    [ 999:0] lane_tx;
  wire    [   4:0] ev_inj_sym;

  // RX instance inputs and outputs
  logic   [ 999:0] lane_rx;
  logic            mk_valid;
  logic   [   7:0] mk_good;
  logic   [   3:0] cfg_rx_log2;
  logic   [   3:0] cfg_lock_good;
  logic   [   3:0] cfg_lock_bad;
  logic            cfg_prbs_rx;
  wire    [ 999:0] rx_sym;
  wire             rx_valid;
  wire             rx_cw_start;
  wire    [   6:0] rx_cw_off;
  wire             rx_cw_marker;
  wire    [   7:0] rx_lock;
  wire             rx_align;
  wire    [  23:0] rx_map;
  wire    [   5:0] rx_skew;
  wire             rx_skew_err;
  wire    [   7:0] ev_bad_mk;
  wire    [   7:0] ev_bip_err;
  wire    [  63:0] ev_prbs_err;
  wire    [   7:0] prbs_lock;

  // One instance carries both directions: its core side drives the channel
  // and its RX side receives it, so each half sees only the other's line.
  bd_lane #(
      .TRACKS    (TRACKS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .clk_core              (clk),
      .rst_core_n            (rst_tx_n),
      .clk_rx                (clk),
      .rst_rx_n              (rst_rx_n),
      .bd_fenc_req           (fenc_req),
      .bd_fenc_req_first     (fenc_req_first),
      .bd_pcs_tx_beat        (pcs_beat),
      .bd_pcs_tx_beat_mark   (pcs_beat_mark),
      .bd_lane_req           (lane_req),
      .bd_lane_req_reseed    (lane_req_reseed),
      .bd_lane_mk_debt       (lane_mk_debt),
      .bd_lane_tx_beat       (lane_beat),
      .bd_lane_tx_beat_valid (lane_beat_valid),
      .bd_lane_tx_beat_marker(lane_beat_marker),
      .bd_lane_tx_beat_mark  (lane_beat_mark),
      .bd_fenc_sym           (fenc_sym),
      .bd_fenc_cw_start      (fenc_cw_start),
      .bd_fenc_cw_off        (fenc_cw_off),
      .bd_fenc_cw_marker     (fenc_cw_marker),
      .lane_tx               (lane_tx),
      .bd_lane_ev_inj_sym    (ev_inj_sym),
      .cfg_mk_period_log2    (cfg_mk_log2),
      .cfg_prbs_tx_en        (cfg_prbs_tx),
      .cfg_inj_en            (cfg_inj_en),
      .cfg_inj_count         (cfg_inj_count),
      .cfg_inj_mode          (cfg_inj_mode),
      .cfg_inj_lane          (cfg_inj_lane),
      .cfg_inj_period        (cfg_inj_period),
      .cfg_inj_seed          (cfg_inj_seed),
      .lane_rx               (lane_rx),
      .bd_fcor_mk_valid      (mk_valid),
      .bd_fcor_mk_good       (mk_good),
      .bd_lane_rx_sym        (rx_sym),
      .bd_lane_rx_valid      (rx_valid),
      .bd_lane_rx_cw_start   (rx_cw_start),
      .bd_lane_rx_cw_off     (rx_cw_off),
      .bd_lane_rx_cw_marker  (rx_cw_marker),
      .bd_lane_rx_lock       (rx_lock),
      .bd_lane_rx_align      (rx_align),
      .bd_lane_rx_map        (rx_map),
      .bd_lane_rx_skew       (rx_skew),
      .bd_lane_rx_skew_err   (rx_skew_err),
      .bd_lane_ev_bad_mk     (ev_bad_mk),
      .bd_lane_ev_bip_err    (ev_bip_err),
      .bd_lane_ev_prbs_err   (ev_prbs_err),
      .bd_lane_prbs_lock     (prbs_lock),
      .cfg_rx_mk_period_log2 (cfg_rx_log2),
      .cfg_lock_good         (cfg_lock_good),
      .cfg_lock_bad          (cfg_lock_bad),
      .cfg_prbs_rx_en        (cfg_prbs_rx)
  );


  // Fenc and pcs stand-ins

  bit              stream_on = 0;
  bit              junk_fill = 0;
  bit              quiet_check = 0;
  longint          first_start = -1;
  longint          line_index = 0;
  longint          req_cw = 0;
  int              req_beat = 0;
  int              req_q                [   $];
  longint          req_time_q           [   $];
  logic   [1027:0] beat_store           [longint];
  bit              cw_is_marker         [longint];
  logic   [1027:0] pcs_pipe             [ 0:3];
  bit              pcs_pipe_v           [ 0:3];
  longint          pcs_count = 0;
  logic   [   9:0] tx_hist              [HIST];
  longint          tx_time              [HIST];
  longint          lat_min = 0;
  longint          lat_max = 0;
  int              tx_errors = 0;
  int              debt_count = 0;
  int              marker_beats = 0;
  longint          tx_markers_off96 = 0;

  function automatic longint need_line(longint j, int b);
    return (CW * j + (1028 * b) / 10) / 100;
  endfunction

  function automatic logic [1027:0] pcs_pattern(longint n);
    logic [1027:0] v;
    for (int w = 0; w < 33; w++)
    v[32*w+:32] = 32'(n * 32'h9E37_79B9 + w * 32'h7F4A_7C15) ^ 32'(n << 8);
    v[1027:1024] = 4'(n);
    return v;
  endfunction

  longint          cache_id  [2] = '{-1, -1};
  logic   [1027:0] cache_beat[2];

  function automatic logic [1027:0] get_beat(longint id);
    int slot = int'(id % 2);
    if (cache_id[slot] != id) begin
      cache_id[slot]   = id;
      cache_beat[slot] = beat_store[id];
    end
    return cache_beat[slot];
  endfunction

  // Line filled with the tail of the fixed field and a valid lane number, which makes a marker
  // candidate every 20 bits of every lane
  bit flood = 0;
  localparam logic [19:0] FLOOD_WORD = {4'hD, 4'h2, MK_FIXED[63:52]};

  // Line with a false marker in most 80-bit slots of every lane share past the marker. Each
  // slot holds one of four kinds: exact with a valid lane number, within the error limit,
  // beyond it, or exact with a broken lane number. The start in the slot is even in one
  // marker period and odd in the next, so no two false markers are a marker distance apart.
  bit mk_flood = 0;
  int mk_flood_cw = 16;
  longint mk_flood_count[4];

  function automatic logic [31:0] flood_hash(longint j, int l, int slot);
    logic [63:0] x = 64'(j) * 64'h9E37_79B9_7F4A_7C15 ^ 64'(l * 32'h85EB_CA6B) ^
        64'(slot * 32'hC2B2_AE35);
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  function automatic logic [71:0] false_marker(logic [31:0] h);
    logic [63:0] fixed = MK_FIXED;
    logic [2:0] id = h[10:8];
    int errors = 0;
    logic [7:0] lane_field = {~{1'b0, id}, {1'b0, id}};
    case (h[1:0])
      2'd1: errors = 1 + int'(h[12:11]);
      2'd2: errors = 5 + int'(h[12:11]);
      2'd3: lane_field[4] = ~lane_field[4];
      default: errors = 0;
    endcase
    for (int k = 0; k < errors; k++) fixed[(int'(h[18:13])+9*k)%64] ^= 1'b1;
    return {lane_field, fixed};
  endfunction

  // Kind of the false marker at a slot, or -1 for none
  function automatic int flood_slot(longint j, int l, int slot, output int start,
                                    output logic [71:0] word);
    logic [31:0] h = flood_hash(j, l, slot);
    start = 120 + 80 * slot + 2 * int'(h[5:4]) + int'((j / mk_flood_cw) % 2);
    word  = false_marker(h);
    return (h[7:6] == 2'd0) ? -1 : int'(h[1:0]);
  endfunction

  function automatic logic [9:0] cw_symbol(longint j, int s);
    logic [9:0] v;
    if (flood && !(cw_is_marker[j] && s < 96)) begin
      v = ((s / 8) % 2 == 0) ? FLOOD_WORD[9:0] : FLOOD_WORD[19:10];
    end else if (s < MSG) begin
      for (int bit_i = 0; bit_i < 10; bit_i++) begin
        int m = 10 * s + bit_i;
        int b = m / 1028;
        logic [1027:0] beat = get_beat(j * 5 + b);
        v[bit_i] = beat[m-1028*b];
      end
    end else begin
      v = 10'(j * 37 + s * 11) ^ 10'(j >> 4);
    end
    // Overlay the false markers on the lane bits of this symbol
    if (mk_flood && s >= 96) begin
      int l = s % 8;
      int t0 = 10 * (s / 8);
      for (int bit_i = 0; bit_i < 10; bit_i++) begin
        int t = t0 + bit_i;
        int slot = (t - 120) / 80;
        int start;
        logic [71:0] word;
        int kind = flood_slot(j, l, slot, start, word);
        if (kind >= 0 && t >= start && t < start + 72) v[bit_i] = word[t-start];
        if (kind >= 0 && t == start) mk_flood_count[kind]++;
      end
    end
    return v;
  endfunction

  // Stand-in for stale words left in the encoder output
  function automatic logic [999:0] junk_line();
    logic [1023:0] v;
    for (int w = 0; w < 32; w++) v[32*w+:32] = $urandom;
    return v[999:0];
  endfunction

  function automatic void fail(string msg);
    $display("  FAIL [%s] cycle %0d: %s", test_name, cycle, msg);
    tx_errors++;
  endfunction

  // Channel: permutation, skew, bit offset and bit errors

  logic   [999:0] rx_next;
  int             perm                [LANES];
  int             delay_bits          [LANES];
  bit             chq                 [LANES] [$];
  logic   [124:0] ch_prev             [LANES];
  longint         tx_bit_base         [LANES];
  bit             err_at              [LANES] [longint];
  bit             corrupt_marker      [LANES];
  longint         tx_mk_pos           [LANES] [$];
  bit             bip_ref_on = 0;
  logic   [  7:0] bip_acc             [LANES];
  logic   [  7:0] bip_done            [LANES];
  int             bip_marks           [LANES];
  longint         bip_last            [LANES];
  int             bip_ref_checked = 0;

  // Error scheduling per marker, used by the BIP tests
  bit             bip_every = 0;
  int             bip_err_lane = -1;
  int             bip_err_plan = 0;
  int             bip_expected = 0;
  longint         period_bits = 0;

  function automatic void channel_reset();
    for (int p = 0; p < LANES; p++) begin
      chq[p].delete();
      for (int i = 0; i < delay_bits[p]; i++) chq[p].push_back($urandom_range(0, 1));
      err_at[p].delete();
      tx_mk_pos[p].delete();
      corrupt_marker[p] = 0;
      bip_acc[p] = 0;
      bip_done[p] = 0;
      bip_marks[p] = 0;
      bip_last[p] = 0;
    end
  endfunction

  // Step the channel by one lane word per lane
  function automatic void channel_step();
    logic [124:0] word[LANES];
    logic [249:0] win;
    int mk_off;
    for (int l = 0; l < LANES; l++) begin
      win = {lane_tx[LW*l+:LW], ch_prev[l]};
      mk_off = -1;
      for (int o = 0; o < LW; o++) begin
        if (win[o+:64] == MK_FIXED && mk_off < 0) mk_off = o;
      end
      if (mk_off >= 0) begin
        longint x = tx_bit_base[l] + mk_off;
        tx_mk_pos[l].push_back(x);
        if (tx_mk_pos[l].size() > 8) void'(tx_mk_pos[l].pop_front());
        if (bip_ref_on) begin
          // Reference BIP: marker k carries the interval closed at marker k-1
          if (bip_marks[l] >= 2) begin
            logic [7:0] field = win[mk_off+72+:8];
            bip_ref_checked++;
            if (field != bip_done[l])
              fail($sformatf(
                   "TX BIP lane %0d marker field %02x, reference %02x", l, field, bip_done[l]));
          end
        end
        if (bip_every) err_at[l][x+period_bits/2] = 1;
        if (bip_err_lane == l && bip_err_plan > 0) begin
          longint e = x + period_bits / 2 + $urandom_range(0, 7);
          case (bip_err_plan % 3)
            0: begin
              err_at[l][e] = 1;
              bip_expected++;
            end
            1: begin
              err_at[l][e]   = 1;
              err_at[l][e+8] = 1;
            end
            default: begin
              err_at[l][e]   = 1;
              err_at[l][e+3] = 1;
              bip_expected++;
            end
          endcase
          bip_err_plan--;
        end
        if (corrupt_marker[l]) begin
          for (int k = 0; k < 6; k++) win[mk_off+3*k] = ~win[mk_off+3*k];
        end
      end
      // Reference BIP accumulation over the older word, bit serial
      if (bip_ref_on)
        for (int i = 0; i < LW; i++) begin
          longint x = tx_bit_base[l] + i;
          if (mk_off == i) begin
            if (bip_marks[l] >= 1) bip_done[l] = bip_acc[l];
            else bip_done[l] = 8'd0;
            bip_acc[l]  = 8'd0;
            bip_last[l] = x;
            bip_marks[l]++;
          end
          bip_acc[l][(x-bip_last[l])%8] ^= lane_tx_bit(win, i);
        end
      word[l] = win[124:0];
      if (err_at[l].size() > 0) begin
        longint x;
        void'(err_at[l].first(x));
        while (x < tx_bit_base[l] + LW) begin
          if (x >= tx_bit_base[l]) word[l][x-tx_bit_base[l]] = ~word[l][x-tx_bit_base[l]];
          err_at[l].delete(x);
          if (err_at[l].size() == 0 || err_at[l].first(x) == 0) break;
        end
      end
      ch_prev[l] = win[249:125];
      tx_bit_base[l] += LW;
    end
    for (int p = 0; p < LANES; p++) begin
      for (int i = 0; i < LW; i++) chq[p].push_back(word[perm[p]][i]);
      for (int i = 0; i < LW; i++) rx_next[LW*p+i] = chq[p].pop_front();
    end
  endfunction

  function automatic bit lane_tx_bit(logic [249:0] win, int i);
    return win[i];
  endfunction

  // RX checker and verdict driver

  bit           check_on = 0;
  bit           inj_check = 0;
  bit           anchored = 0;
  longint       rx_base = 0;
  longint       rx_lines = 0;
  longint       rx_codewords = 0;
  longint       rx_markers = 0;
  longint       rx_markers_off96 = 0;
  longint       sym_mismatch = 0;
  longint       verdict_q            [$];
  logic   [7:0] verdict_mask = 8'hFF;
  int           verdict_count = 0;
  int           bad_mk_total = 0;
  int           bip_err_total = 0;
  longint       prbs_err_total = 0;
  longint       inj_ev_total = 0;
  int           cw_mismatch          [longint];
  int           cw_first_sym         [longint];
  int           cw_last_sym          [longint];
  int           cw_lane_bad          [longint];
  int           cw_parity_bad        [longint];
  longint       align_cycle = -1;
  logic         rx_sym_q             [$];

  function automatic void rx_check();
    if (!rx_valid) begin
      if (anchored && check_on)
        fail($sformatf(
             "rx_valid dropped while checking, lock %02x align %0d skew_err %0d",
             rx_lock,
             rx_align,
             rx_skew_err
             ));
      anchored = 0;
      return;
    end
    if (!anchored) begin
      // Anchor on a data codeword start by matching its head in the TX history
      if (rx_cw_start && !rx_cw_marker && rx_cw_off <= 40) begin
        longint hit = -1;
        for (longint j = req_cw - 1; j >= 0 && j > req_cw - 200; j--) begin
          bit same = 1;
          if (!beat_store.exists(j * 5)) continue;
          for (int k = rx_cw_off; k < 100 && same; k++) begin
            if (rx_sym[10*k+:10] != tx_hist[(CW*j+k-rx_cw_off)%HIST]) same = 0;
          end
          if (same) begin
            hit = j;
            break;
          end
        end
        if (hit >= 0) begin
          anchored = 1;
          rx_base  = CW * hit - rx_cw_off;
        end
      end
      if (!anchored) return;
    end
    rx_lines++;
    for (int k = 0; k < 100; k++) begin
      longint i = rx_base + k;
      logic [9:0] want = tx_hist[i%HIST];
      longint lat = cycle - 1 - tx_time[i%HIST];
      if (lat_min == 0 || lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      if (rx_sym[10*k+:10] != want) begin
        longint j = i / CW;
        int s = int'(i % CW);
        if (inj_check) begin
          sym_mismatch++;
          if (!cw_mismatch.exists(j)) begin
            cw_mismatch[j]   = 0;
            cw_first_sym[j]  = s;
            cw_lane_bad[j]   = 0;
            cw_parity_bad[j] = 0;
          end
          cw_mismatch[j]++;
          cw_last_sym[j] = s;
          if (s % 8 != cfg_inj_lane) cw_lane_bad[j]++;
          if (s < MSG) cw_parity_bad[j]++;
        end else if (check_on) begin
          fail($sformatf(
               "symbol %0d of codeword %0d: got %03x want %03x", s, j, rx_sym[10*k+:10], want));
          check_on = 0;
        end
      end
    end
    // Codeword framing against the stream
    begin
      longint first_start = ((rx_base + CW - 1) / CW) * CW;
      bit want_start = (first_start < rx_base + 100);
      if (check_on && (rx_cw_start != want_start)) fail("cw_start mismatch");
      if (check_on && want_start) begin
        longint j = first_start / CW;
        if (rx_cw_off != 7'(first_start - rx_base))
          fail($sformatf("cw_off %0d want %0d", rx_cw_off, first_start - rx_base));
        if (rx_cw_marker != cw_is_marker[j]) fail("cw_marker mismatch");
        rx_codewords++;
        if (rx_cw_marker) begin
          rx_markers++;
          if (rx_cw_off == 7'd96) rx_markers_off96++;
          if (CW * j % 100 == 96) tx_markers_off96++;
        end
      end
    end
    rx_base += 100;
  endfunction

  // Main cycle process

  longint fenc_req_time[$];

  always @(posedge clk) begin
    cycle++;
    test_cycles++;
    if (test_limit != 0 && test_cycles > test_limit) begin
      $display("  FAIL [%s] watchdog after %0d cycles", test_name, test_cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "lane watchdog");
    end

    // Expect zero lanes until the first codeword line has passed the stripe stages
    if (quiet_check) begin
      if (first_start < 0 || cycle <= first_start + 3) begin
        if (lane_tx != '0) fail("lane word sent before the first codeword after the TX reset");
      end else begin
        if (lane_tx[63:0] != MK_FIXED) fail("first lane word after the TX reset is not a marker");
        $display("  first codeword reached the lanes 3 cycles after its first line");
        quiet_check = 0;
      end
    end

    // Sample TX instance outputs of the last cycle
    if (rst_tx_n && stream_on) begin
      if (lane_mk_debt) debt_count++;
      if (lane_req && lane_mk_debt) fail("request and marker debt together");
      if (lane_req || lane_mk_debt) begin
        if (req_q.size() == 0) fail("lane request without fenc request");
        else begin
          automatic int id = req_q.pop_front();
          automatic bit mk_cw = ((id / 5) % (1 << cfg_mk_log2) == 0);
          if (lane_req_reseed != (lane_req && mk_cw && (id % 5 == 1))) fail("reseed flag");
          if (lane_mk_debt != (mk_cw && (id % 5 == 0)))
            fail($sformatf("marker debt id %0d debt %0d req %0d", id, lane_mk_debt, lane_req));
        end
      end
      if (lane_req) begin
        pcs_pipe_v[0] <= 1'b1;
        pcs_pipe[0]   <= pcs_pattern(pcs_count);
        pcs_count++;
      end else begin
        pcs_pipe_v[0] <= 1'b0;
      end
      if (lane_beat_valid) begin
        automatic longint t = fenc_req_time.pop_front();
        automatic int id = req_time_q.size() > 0 ? int'(req_time_q.pop_front()) : -1;
        if (cycle - 1 - t != 7) fail($sformatf("beat returned after %0d cycles", cycle - 1 - t));
        beat_store[id] = lane_beat;
        if (cache_id[id%2] == id) cache_id[id%2] = -1;
        if (id % 5 == 0) begin
          cw_is_marker[id/5] = lane_beat_marker;
          if (lane_beat_marker) marker_beats++;
          if (lane_beat_marker != ((id / 5) % (1 << cfg_mk_log2) == 0))
            fail("marker codeword spacing");
        end else if (lane_beat_marker) fail("marker flag on a data beat");
        if (beat_store.exists(id - 100)) beat_store.delete(id - 100);
      end
    end else begin
      pcs_pipe_v[0] <= 1'b0;
    end
    for (int i = 1; i < 4; i++) begin
      pcs_pipe[i]   <= pcs_pipe[i-1];
      pcs_pipe_v[i] <= pcs_pipe_v[i-1];
    end
    pcs_beat <= pcs_pipe_v[3] ? pcs_pipe[3] : pcs_pattern(-1);
    pcs_beat_mark <= pcs_pipe[3][3:0];

    // Issue fenc requests ahead of need
    fenc_req <= 1'b0;
    fenc_req_first <= 1'b0;
    if (stream_on) begin
      if (need_line(req_cw, req_beat) == line_index + LEAD) begin
        fenc_req <= 1'b1;
        fenc_req_first <= (req_beat == 0);
        req_q.push_back(int'(req_cw * 5 + req_beat));
        // Marker beats 0 are not forwarded to pcs
        req_time_q.push_back(req_cw * 5 + req_beat);
        fenc_req_time.push_back(cycle);
        if (req_beat == 4) begin
          req_beat = 0;
          req_cw++;
        end else req_beat++;
      end
    end

    // Drive the line for this cycle
    fenc_cw_start <= 1'b0;
    fenc_cw_off <= 7'd0;
    fenc_cw_marker <= 1'b0;
    if (stream_on && line_index >= 0) begin
      automatic logic [999:0] line;
      for (int k = 0; k < 100; k++) begin
        automatic longint i = 100 * line_index + k;
        automatic longint j = i / CW;
        automatic int s = int'(i % CW);
        if (s < MSG && !beat_store.exists(j * 5 + (10 * s + 9) / 1028)) begin
          fail($sformatf("beat for codeword %0d symbol %0d missing", j, s));
          line[10*k+:10] = 10'd0;
        end else line[10*k+:10] = cw_symbol(j, s);
        tx_hist[i%HIST] = line[10*k+:10];
        tx_time[i%HIST] = cycle;
        if (s == 0) begin
          if (quiet_check && first_start < 0) first_start = cycle;
          fenc_cw_start <= 1'b1;
          fenc_cw_off <= 7'(k);
          fenc_cw_marker <= cw_is_marker[j];
        end
      end
      fenc_sym <= line;
    end else begin
      fenc_sym <= junk_fill ? junk_line() : '0;
    end
    if (stream_on) line_index++;

    // Channel and RX
    channel_step();
    lane_rx <= rx_next;
    if (rst_rx_n) begin
      rx_check();
      if (ev_bad_mk != 0) bad_mk_total += $countones(ev_bad_mk);
      if (ev_bip_err != 0) bip_err_total += $countones(ev_bip_err);
      for (int p = 0; p < LANES; p++) prbs_err_total += ev_prbs_err[8*p+:8];
      if (rx_cw_marker) verdict_q.push_back(cycle + VERDICT_DLY);
    end
    if (rst_tx_n) inj_ev_total += ev_inj_sym;
    mk_valid <= 1'b0;
    if ($test$plusargs("trace") && test_cycles < 500)
      $display(
          "trace %0d lock %02x align %0d skew_err %0d", test_cycles, rx_lock, rx_align, rx_skew_err
      );
    // The decoder verdict is good only while the RX stream matches the TX stream
    mk_good <= anchored ? verdict_mask : 8'h00;
    if (verdict_q.size() > 0 && verdict_q[0] == cycle) begin
      void'(verdict_q.pop_front());
      mk_valid <= 1'b1;
      verdict_count++;
    end
  end

  // Test steps

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic setup_channel(int max_skew, bit force_max, bit shuffle);
    int order[LANES];
    int base = $urandom_range(0, LW - 1);
    for (int p = 0; p < LANES; p++) order[p] = p;
    if (shuffle) order.shuffle();
    for (int p = 0; p < LANES; p++) begin
      perm[p] = order[p];
      delay_bits[p] = base + $urandom_range(0, LW * max_skew);
    end
    if (force_max) begin
      int lo = $urandom_range(0, LANES - 1);
      int hi = (lo + 1 + $urandom_range(0, LANES - 2)) % LANES;
      delay_bits[lo] = base;
      delay_bits[hi] = base + LW * max_skew;
    end
  endtask

  // Start both sides from reset with traffic
  task automatic start_link(int log2, int lock_good, int lock_bad);
    rst_tx_n <= 1'b0;
    rst_rx_n <= 1'b0;
    stream_on = 0;
    cfg_mk_log2 <= 4'(log2);
    cfg_rx_log2 <= 4'(log2);
    cfg_lock_good <= 4'(lock_good);
    cfg_lock_bad <= 4'(lock_bad);
    cfg_prbs_tx <= 1'b0;
    cfg_prbs_rx <= 1'b0;
    cfg_inj_en <= 1'b0;
    cfg_inj_count <= 5'd0;
    cfg_inj_mode <= 2'd0;
    cfg_inj_lane <= 3'd0;
    cfg_inj_period <= 16'd0;
    cfg_inj_seed <= 16'h1234;
    verdict_mask = 8'hFF;
    check_on = 0;
    inj_check = 0;
    anchored = 0;
    bip_ref_on = 0;
    bip_err_lane = -1;
    req_q.delete();
    req_time_q.delete();
    fenc_req_time.delete();
    verdict_q.delete();
    beat_store.delete();
    cw_is_marker.delete();
    for (int p = 0; p < LANES; p++) begin
      ch_prev[p] = '0;
      tx_bit_base[p] = 0;
    end
    channel_reset();
    cache_id[0] = -1;
    cache_id[1] = -1;
    period_bits = 680 * (1 << log2);
    wait_cycles(4);
    rst_tx_n <= 1'b1;
    rst_rx_n <= 1'b1;
    wait_cycles(2);
    line_index = -LEAD - 2;
    req_cw = 0;
    req_beat = 0;
    stream_on = 1;
    align_cycle = -1;
    test_cycles = 0;
  endtask

  task automatic wait_align(int limit);
    int n = 0;
    while (!rx_align && n < limit) begin
      wait_cycles(1);
      n++;
    end
    align_cycle = test_cycles;
  endtask

  // Wait for anchoring and check data for a number of cycles
  task automatic check_data(int cycles);
    check_on = 1;
    wait_cycles(cycles);
    if (!anchored) fail("RX stream never matched the TX stream");
  endtask

  task automatic finish_test();
    if (tx_errors == 0) begin
      passed++;
      $display("  PASS [%s]", test_name);
    end else begin
      failed++;
    end
    tx_errors = 0;
    check_on  = 0;
  endtask

  task automatic begin_test(string name, longint limit);
    test_name   = name;
    test_limit  = limit;
    test_cycles = 0;
    $display("Running %s", name);
  endtask

  // Lock, deskew and exact data under a skew and permutation
  task automatic test_lock(string name, int log2, int max_skew, int lines, bit need_last_cycle);
    longint rx_cw0;
    begin_test(name, 40000);
    setup_channel(max_skew, 1, 1);
    start_link(log2, 2, 4);
    wait_align(6000);
    if (!rx_align) fail("no alignment");
    else begin
      $display("  aligned %0d cycles after traffic start, skew %0d, map %06x", align_cycle,
               rx_skew, rx_map);
      for (int p = 0; p < LANES; p++) begin
        if (rx_map[3*p+:3] != 3'(perm[p]))
          fail($sformatf("lane %0d mapped to %0d, wired to %0d", p, rx_map[3*p+:3], perm[p]));
      end
      begin
        int lo = 1 << 30, hi = 0;
        for (int p = 0; p < LANES; p++) begin
          lo = (delay_bits[p] < lo) ? delay_bits[p] : lo;
          hi = (delay_bits[p] > hi) ? delay_bits[p] : hi;
        end
        if (rx_skew > (hi - lo) / LW + 1 || rx_skew + 1 < (hi - lo) / LW)
          fail($sformatf("skew %0d for %0d bits", rx_skew, hi - lo));
      end
      rx_cw0 = rx_codewords;
      rx_markers_off96 = 0;
      tx_markers_off96 = 0;
      check_data(lines);
      if (rx_codewords - rx_cw0 < lines / 6) fail("too few codewords checked");
      if (need_last_cycle) begin
        $display(
            "  marker codewords started in the last cycle of the previous codeword: %0d on TX, %0d on RX",
            tx_markers_off96, rx_markers_off96);
        if (tx_markers_off96 == 0 || rx_markers_off96 == 0) fail("marker phase not reached");
      end
    end
    finish_test();
  endtask

  // Relock at the second marker on a line full of marker candidates
  // After an RX reset each lane must lock at its second marker, which arrives within two
  // marker periods, and the lanes are paired at the next one. They align within three periods,
  // the skew and the pipeline. The markers move 5 bits a period at N = 16, so 30 resets place
  // them across the whole word.
  task automatic test_flood();
    int period = 680 * 16 / LW + 1;
    int limit = 3 * period + 4 + 24;
    int slowest = 0;
    begin_test("relock_fragment_flood", 40000);
    setup_channel(4, 1, 1);
    flood = 1;
    start_link(4, 2, 4);
    wait_align(4000);
    if (!rx_align) fail("no alignment");
    for (int r = 0; r < 30; r++) begin
      wait_cycles($urandom_range(1, period));
      rst_rx_n <= 1'b0;
      wait_cycles(3);
      rst_rx_n <= 1'b1;
      test_cycles = 0;
      wait_align(4000);
      if (!rx_align) fail("no alignment after RX reset");
      else if (align_cycle > limit) begin
        fail($sformatf("aligned %0d cycles after RX reset, limit %0d", align_cycle, limit));
      end
      slowest = (align_cycle > slowest) ? int'(align_cycle) : slowest;
    end
    $display("  slowest alignment %0d cycles after RX reset, limit %0d", slowest, limit);
    flood = 0;
    finish_test();
  endtask

  // Lock among false markers
  // After every RX reset each lane must lock at its second true marker, as if the false
  // markers were absent, and the lanes align within three marker periods, the skew and the
  // pipeline. A lane that locks on a false marker shows a wrong lane number, loses lock,
  // counts bad markers or misplaces the data. The resets fall at random phases of the period.
  task automatic test_marker_flood(int resets);
    int period = 680 * 16 / LW + 1;
    int skew = 8;
    int limit = 3 * period + skew + 4 + 24;
    int slowest = 0;
    int late = 0;
    int never = 0;
    logic [7:0] lock_seen = 8'h00;
    begin_test("lock_marker_flood", (resets + 1) * 46 * period);
    setup_channel(skew, 1, 1);
    mk_flood = 1;
    mk_flood_cw = 16;
    for (int k = 0; k < 4; k++) mk_flood_count[k] = 0;
    flood_bad_mk = 0;
    start_link(4, 2, 4);
    for (int r = 0; r <= resets; r++) begin
      if (r > 0) begin
        check_on = 0;
        wait_cycles($urandom_range(1, period));
        rst_rx_n <= 1'b0;
        wait_cycles(3);
        rst_rx_n <= 1'b1;
        anchored = 0;
        lock_seen = 8'h00;
        test_cycles = 0;
      end
      for (int n = 0; n < 40 * period && !rx_align; n++) begin
        wait_cycles(1);
        flood_watch(lock_seen);
      end
      align_cycle = test_cycles;
      if (!rx_align) begin
        never++;
        continue;
      end
      if (align_cycle > limit) late++;
      slowest  = (align_cycle > slowest) ? int'(align_cycle) : slowest;
      check_on = 1;
      for (int n = 0; n < 4 * period; n++) begin
        wait_cycles(1);
        flood_watch(lock_seen);
      end
      if (!anchored) fail("RX stream never matched the TX stream");
      if (!rx_align) fail("alignment lost");
    end
    $display("  false markers sent: %0d exact, %0d within the limit, %0d beyond it, %0d bad lane",
             mk_flood_count[0], mk_flood_count[1], mk_flood_count[2], mk_flood_count[3]);
    $display(
        "  %0d of %0d starts aligned within %0d cycles, %0d later (slowest %0d), %0d not within %0d",
        resets + 1 - late - never, resets + 1, limit, late, slowest, never, 40 * period);
    if (late + never != 0)
      fail($sformatf(
           "%0d of %0d starts not aligned within %0d cycles", late + never, resets + 1, limit));
    if (flood_bad_mk != 0) fail($sformatf("%0d bad markers counted", flood_bad_mk));
    mk_flood = 0;
    check_on = 0;
    finish_test();
  endtask

  // Report a wrong lane number at lock, any lock loss and every bad marker
  int flood_bad_mk = 0;

  function automatic void flood_watch(ref logic [7:0] lock_seen);
    flood_bad_mk += $countones(ev_bad_mk);
    for (int p = 0; p < LANES; p++) begin
      if (rx_lock[p] && !lock_seen[p] && rx_map[3*p+:3] != 3'(perm[p]))
        fail($sformatf("lane %0d locked as lane %0d, wired to %0d", p, rx_map[3*p+:3], perm[p]));
      if (lock_seen[p] && !rx_lock[p]) fail($sformatf("lane %0d lost lock", p));
    end
    lock_seen = rx_lock;
  endfunction

  // Line latency through TX, a two-cycle channel without skew, and RX
  task automatic test_latency(int skew_bits);
    begin_test($sformatf("latency_skew_%0d_bits", skew_bits), 20000);
    setup_channel(0, 0, 1);
    for (int p = 0; p < LANES; p++) delay_bits[p] = 0;
    delay_bits[$urandom_range(0, 7)] = skew_bits;
    start_link(2, 2, 4);
    wait_align(20000);
    if (!rx_align) fail("no alignment");
    lat_min = 0;
    lat_max = 0;
    check_data(500);
    $display("  symbol latency from fenc to RX output: %0d to %0d cycles", lat_min, lat_max);
    // Tx 3, channel 2, RX 3 from the pins of the latest lane; a symbol split
    // over two lane words waits one more cycle, and skew adds to every lane
    if (lat_min != 3 + 2 + 3 + (skew_bits + LW - 1) / LW) fail("minimum latency");
    if (lat_max != 3 + 2 + 3 + 1 + (skew_bits + LW - 1) / LW) fail("maximum latency");
    finish_test();
  endtask

  // Post-FEC verdicts decide lock, raw marker errors do not
  task automatic test_verdict();
    int bad_lane;
    int phys;
    int bad0;
    begin_test("lock_by_verdict", 60000);
    setup_channel(6, 0, 1);
    start_link(4, 2, 3);
    wait_align(20000);
    if (!rx_align) fail("no alignment");
    check_on = 1;
    wait_cycles(300);
    // Corrupt raw markers on one TX lane, verdicts stay good
    bad_lane = $urandom_range(0, 7);
    phys = 0;
    for (int p = 0; p < LANES; p++) if (perm[p] == bad_lane) phys = p;
    check_on = 0;
    corrupt_marker[bad_lane] = 1;
    bad0 = bad_mk_total;
    wait_cycles(87 * 10);
    if (rx_lock != 8'hFF) fail("lock lost on raw marker errors with good verdicts");
    if (bad_mk_total != bad0) fail("bad markers counted with good verdicts");
    corrupt_marker[bad_lane] = 0;
    // Bad verdicts for one logical lane: lock goes after exactly cfg_lock_bad
    begin
      int seen = 0;
      int lost_at = -1;
      verdict_mask = ~(8'd1 << bad_lane);
      check_on = 0;
      while (seen < 6 && lost_at < 0) begin
        wait_cycles(1);
        if (mk_valid) begin
          seen++;
          wait_cycles(1);
          if (!rx_lock[phys]) lost_at = seen;
          else if (rx_lock != 8'hFF) fail("wrong lane lost lock");
        end
      end
      verdict_mask = 8'hFF;
      check_on = 0;
      // The bad marker event leaves a register one cycle after the lock is dropped
      wait_cycles(1);
      if (lost_at != 3) fail($sformatf("lock lost after %0d bad verdicts, want 3", lost_at));
      if (bad_mk_total - bad0 != 3)
        fail($sformatf("%0d bad markers counted, want 3", bad_mk_total - bad0));
    end
    wait_cycles(2);
    if (rx_align) fail("still aligned after lock loss");
    wait_align(20000);
    if (!rx_align) fail("no realignment after lock loss");
    anchored = 0;
    check_data(1500);
    // One bad verdict is counted and kept
    bad0 = bad_mk_total;
    verdict_mask = ~(8'd1 << bad_lane);
    while (!mk_valid) wait_cycles(1);
    wait_cycles(1);
    verdict_mask = 8'hFF;
    wait_cycles(400);
    if (bad_mk_total - bad0 != 1) fail("single bad verdict not counted once");
    if (rx_lock != 8'hFF || !rx_align) fail("single bad verdict dropped lock");
    finish_test();
  endtask

  // BIP counts from channel bit errors placed between markers
  task automatic test_bip();
    begin_test("bip_exact", 80000);
    setup_channel(5, 0, 1);
    start_link(4, 2, 4);
    bip_ref_on = 1;
    wait_align(20000);
    if (!rx_align) fail("no alignment");
    wait_cycles(200);
    bip_err_total = 0;
    bip_expected  = 0;
    bip_err_lane  = $urandom_range(0, 7);
    bip_err_plan  = 12;
    while (bip_err_plan > 0) wait_cycles(1);
    wait_cycles(87 * 4);
    bip_err_lane = -1;
    if (!rx_align) fail("alignment lost");
    $display("  BIP errors %0d, expected %0d, TX BIP fields checked %0d", bip_err_total,
             bip_expected, bip_ref_checked);
    if (bip_err_total != bip_expected) fail("BIP error count");
    if (bip_ref_checked < 40) fail("too few TX BIP fields checked");
    finish_test();
  endtask

  // First BIP check at the third marker after lock
  // One bit error in every marker interval of every lane makes every checked marker
  // report a BIP error, so the first report shows where checking starts.
  task automatic test_bip_start();
    int markers[LANES];
    int first_err[LANES];
    int errors[LANES];
    logic [7:0] was_locked = 8'h00;
    begin_test("bip_first_check", 40000);
    setup_channel(4, 0, 1);
    bip_every = 1;
    start_link(4, 2, 4);
    for (int p = 0; p < LANES; p++) begin
      markers[p] = 0;
      first_err[p] = -1;
      errors[p] = 0;
    end
    // A BIP error leaves a register one cycle after its marker, so it is counted
    // against the last marker, and the loop runs one cycle past the last one
    for (int n = 0; n <= 87 * 9; n++) begin
      wait_cycles(1);
      for (int p = 0; p < LANES; p++) begin
        if (ev_bip_err[p] && markers[p] > 0) begin
          errors[p]++;
          if (first_err[p] < 0) first_err[p] = markers[p];
        end
        if (n == 87 * 9) continue;
        if (rx_lock[p] && !was_locked[p]) markers[p] = 0;
        if (rx_lock[p] && u_dut.mk_evt[p]) markers[p]++;
        if (!rx_lock[p] && was_locked[p]) fail($sformatf("lane %0d lost lock", p));
      end
      was_locked = rx_lock;
    end
    bip_every = 0;
    for (int p = 0; p < LANES; p++) begin
      $display("  lane %0d: %0d markers after lock, first BIP error at marker %0d, %0d errors", p,
               markers[p], first_err[p], errors[p]);
      if (markers[p] < 5)
        fail($sformatf("lane %0d saw only %0d markers after lock", p, markers[p]));
      else if (first_err[p] != 3 || errors[p] != markers[p] - 2)
        fail($sformatf(
             "lane %0d: BIP checked from marker %0d, %0d of %0d markers",
             p,
             first_err[p],
             errors[p],
             markers[p]
             ));
    end
    finish_test();
  endtask

  // PRBS31 bit errors counted exactly
  task automatic test_prbs();
    int injected = 0;
    begin_test("prbs31_exact", 20000);
    setup_channel(3, 0, 1);
    start_link(4, 2, 4);
    cfg_prbs_tx <= 1'b1;
    cfg_prbs_rx <= 1'b1;
    wait_cycles(60);
    if (prbs_lock != 8'hFF) fail("PRBS checker not locked");
    prbs_err_total = 0;
    wait_cycles(200);
    if (prbs_err_total != 0) fail("PRBS errors without line errors");
    for (int n = 0; n < 40; n++) begin
      int l = $urandom_range(0, 7);
      longint x = tx_bit_base[l] + 300 + $urandom_range(0, 3000);
      while (err_at[l].exists(x)) x++;
      err_at[l][x] = 1;
      injected++;
      wait_cycles(3);
    end
    wait_cycles(200);
    $display("  PRBS errors %0d, injected %0d", prbs_err_total, injected);
    if (prbs_err_total != injected) fail("PRBS error count");
    if (prbs_lock != 8'hFF) fail("PRBS lock lost");
    finish_test();
  endtask

  // Skew beyond the range is reported and no alignment is made
  task automatic test_skew_err();
    begin_test("skew_beyond_32", 20000);
    setup_channel(0, 0, 1);
    delay_bits[3] = LW * 40 + 17;
    start_link(4, 2, 4);
    wait_cycles(3000);
    if (!rx_skew_err) fail("skew error not reported");
    if (rx_align) fail("aligned with 40 cycles of skew");
    finish_test();
  endtask

  // RX reset in traffic, then TX reset in traffic
  task automatic test_reset();
    begin_test("reset_in_traffic", 60000);
    setup_channel(32, 1, 1);
    start_link(4, 2, 4);
    wait_align(20000);
    check_data(800);
    check_on = 0;
    rst_rx_n <= 1'b0;
    wait_cycles(3);
    rst_rx_n <= 1'b1;
    anchored = 0;
    wait_cycles(1);
    if (rx_align || rx_valid) fail("aligned right after reset");
    wait_align(20000);
    if (!rx_align) fail("no alignment after RX reset");
    check_data(800);
    // TX side alone: the lanes go quiet, the stream restarts and the RX relocks on it
    check_on = 0;
    junk_fill = 1;
    first_start = -1;
    rst_tx_n <= 1'b0;
    stream_on = 0;
    #0.5;
    if (lane_tx != '0) fail("lanes not cleared as the TX reset is asserted");
    quiet_check = 1;
    wait_cycles(3);
    req_q.delete();
    req_time_q.delete();
    fenc_req_time.delete();
    beat_store.delete();
    cw_is_marker.delete();
    cache_id[0] = -1;
    cache_id[1] = -1;
    rst_tx_n <= 1'b1;
    wait_cycles(2);
    line_index = -LEAD - 2;
    req_cw = 0;
    req_beat = 0;
    stream_on = 1;
    anchored = 0;
    wait_cycles(200);
    junk_fill = 0;
    if (quiet_check) fail("first codeword never reached the lanes after the TX reset");
    quiet_check = 0;
    wait_align(20000);
    if (!rx_align) fail("no alignment after TX reset");
    check_data(800);
    finish_test();
  endtask

  // Symbol error injection: exact count per codeword and mode rules
  task automatic test_inject(int mode, int count, int period);
    longint injected_cw = 0;
    longint last_j = -1;
    longint ev0;
    begin_test($sformatf("inject_mode%0d", mode), 40000);
    setup_channel(4, 0, 1);
    start_link(4, 2, 4);
    wait_align(20000);
    check_data(300);
    cw_mismatch.delete();
    sym_mismatch = 0;
    inj_check = 1;
    cfg_inj_mode   <= 2'(mode);
    cfg_inj_count  <= 5'(count);
    cfg_inj_lane   <= 3'($urandom_range(0, 7));
    cfg_inj_period <= 16'(period);
    cfg_inj_seed   <= 16'($urandom_range(1, 65535));
    wait_cycles(2);
    ev0 = inj_ev_total;
    cfg_inj_en <= 1'b1;
    wait_cycles(600);
    cfg_inj_en <= 1'b0;
    wait_cycles(80);
    if (!rx_align) fail("alignment lost");
    foreach (cw_mismatch[j]) begin
      int want = (mode == 2 && count > 30) ? 30 : count;
      injected_cw++;
      if (cw_mismatch[j] != want)
        fail($sformatf("codeword %0d has %0d bad symbols, want %0d", j, cw_mismatch[j], want));
      if (mode == 1 && cw_lane_bad[j] != 0) fail("symbol off the chosen lane");
      if (mode == 2 && cw_parity_bad[j] != 0) fail("symbol outside parity");
      if (mode == 3 && cw_last_sym[j] - cw_first_sym[j] != want - 1) fail("burst not consecutive");
      if (last_j >= 0 && j - last_j != period + 1)
        fail($sformatf("codewords %0d and %0d injected", last_j, j));
      last_j = j;
    end
    $display("  %0d codewords injected, %0d symbols, event count %0d", injected_cw, sym_mismatch,
             inj_ev_total - ev0);
    if (injected_cw < 10) fail("too few injected codewords");
    if (inj_ev_total - ev0 != sym_mismatch) fail("injection event count");
    inj_check = 0;
    finish_test();
  endtask

  string case_name;

  initial begin
    for (int p = 0; p < LANES; p++) begin
      perm[p] = p;
      delay_bits[p] = 0;
    end
    if ($test$plusargs("seed")) begin
      int s;
      void'($value$plusargs("seed=%d", s));
      void'($urandom(s));
    end

    // Run one named case alone, so that each is reported on its own
    if ($value$plusargs("case=%s", case_name)) begin
      $display("running case %s alone", case_name);
      case (case_name)
        "lock_n4_skew32_ambiguous": test_lock(case_name, 2, 32, 2000, 0);
        "lock_n8_skew32_ambiguous": test_lock(case_name, 3, 32, 2000, 0);
        "relock_fragment_flood": test_flood();
        "lock_marker_flood": test_marker_flood(30);
        default: begin
          $display("  FAIL unknown case %s", case_name);
          failed++;
        end
      endcase
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "lane case %s failed", case_name);
      $finish;
    end

    // Run the cases whose skew fits a short delay FIFO in the reduced build
    if (FIFO_DEPTH < 32) begin
      $display("reduced build: %0d candidates and %0d delay words a lane", TRACKS, FIFO_DEPTH);
      test_latency(0);
      test_latency(LW * 5);
      test_lock("lock_n16_skew6", 4, 6, 3000, 1);
      test_verdict();
      test_bip();
      test_bip_start();
      test_prbs();
      test_skew_err();
      test_inject(0, 15, 0);
      test_inject(3, 31, 0);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "lane tests failed");
      $finish;
    end

    test_latency(0);
    test_latency(LW * 5);
    test_lock("lock_n4_skew9", 2, 9, 3000, 1);
    test_lock("lock_n8_skew20", 3, 20, 2500, 0);
    test_lock("lock_n16_skew32", 4, 32, 6000, 1);
    test_verdict();
    test_bip();
    test_bip_start();
    test_prbs();
    test_skew_err();
    test_reset();
    test_inject(0, 15, 0);
    test_inject(1, 15, 1);
    test_inject(2, 31, 2);
    test_inject(3, 31, 0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lane tests failed");
    $finish;
  end

endmodule
