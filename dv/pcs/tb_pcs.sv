// PCS loopback testbench

`timescale 1ps / 1ps

module tb_pcs;

  `include "bd_pcs_model.svh"

  localparam int PERIOD = 2353;
  localparam int RUN_CYCLES = 12000;
  localparam int DRAIN_CYCLES = 3000;
  localparam int WATCHDOG = 40000;
  localparam int PIPE = 3;
  localparam int TX_LAT = 2;
  localparam int RX_LAT = 2;
  localparam int SNOOP_LAT = 4;
  localparam int VERDICT_WAIT = 5;

  bit clk = 0;
  bit rst_n = 0;
  always #(PERIOD / 2) clk = ~clk;

  // DUT signals
  logic          bd_lane_req;
  logic          bd_lane_req_reseed;
  logic [1023:0] bd_mtx_beat;
  logic [  15:0] bd_mtx_beat_ctrl;
  logic [   3:0] bd_mtx_beat_mark;
  logic          msg_valid;
  logic [  47:0] msg_data;
  logic          msg_urgent;
  logic          slot_owed = 0;
  logic          msg_nack;
  logic [  11:0] msg_ack;
  logic          local_fault_in;
  logic          remote_fault_in;
  wire           bd_pcs_req;
  wire           bd_pcs_slot_req;
  wire           bd_pcs_slot_notice;
  wire           bd_pcs_ev_cut;
  wire           bd_pcs_msg_ready;
  wire           bd_pcs_msg_wait;
  wire  [1027:0] bd_pcs_tx_beat;
  wire  [   3:0] bd_pcs_tx_beat_mark;
  wire  [   1:0] bd_pcs_ev_msg_sent;
  logic [1027:0] fcor_beat;
  logic          fcor_valid;
  logic          fcor_poison;
  logic          fcor_first;
  logic          fcor_reseed;
  logic          fcor_byp;
  logic [  11:0] fcor_age;
  logic          fcor_byp_valid;
  logic          fcor_byp_bad;
  logic [ 999:0] raw_sym;
  logic          raw_valid;
  logic          raw_cw_start;
  logic [   6:0] raw_cw_off;
  logic          lane_cw_marker;
  logic          align;
  logic [  71:0] stamp;
  bit            lf_expect = 1;
  int            raw_line_idx;
  logic          raw_line_marker;
  wire  [1023:0] rx_words;
  wire  [  15:0] rx_ctrl;
  wire  [   3:0] rx_poison;
  wire           rx_valid;
  wire           rx_first;
  wire           rx_byp;
  wire           rx_idle;
  wire  [  11:0] rx_age;
  wire           rx_local_fault;
  wire           rx_remote_fault;
  wire           snoop_valid;
  wire  [  47:0] snoop_msg;
  wire  [   4:0] ev_bad_block;
  wire  [   4:0] ev_msg_drop;

  // Receiver's E and the value the PCS saw in each cycle. ACK_CREDIT and NACK offers carry the E
  // of the cycle in which they are taken.
  bit [11:0] expected;
  bit [11:0] ack_at[int];
  wire msg_seq = msg_data[3:0] == 4'h1 || msg_data[3:0] == 4'h2;
  wire [47:0] msg_taken = msg_seq ? {msg_data[47:16], expected, msg_data[3:0]} : msg_data;

  bd_pcs dut (
      .clk_core              (clk),
      .rst_core_n            (rst_n),
      .clk_rx                (clk),
      .rst_rx_n              (rst_n),
      .bd_lane_req           (bd_lane_req),
      .bd_lane_req_reseed    (bd_lane_req_reseed),
      .bd_mtx_beat           (bd_mtx_beat),
      .bd_mtx_beat_ctrl      (bd_mtx_beat_ctrl),
      .bd_mtx_beat_mark      (bd_mtx_beat_mark),
      .msg_valid             (msg_valid),
      .msg_data              (msg_taken),
      .msg_urgent            (msg_urgent),
      .msg_nack              (msg_nack),
      .msg_ack               (msg_ack),
      .bd_mtx_slot_owed      (slot_owed),
      .bd_cdc_local_fault    (local_fault_in),
      .bd_cdc_remote_fault   (remote_fault_in),
      .cfg_fault_en          (1'b1),
      .bd_pcs_req            (bd_pcs_req),
      .bd_pcs_slot_req       (bd_pcs_slot_req),
      .bd_pcs_slot_notice    (bd_pcs_slot_notice),
      .bd_pcs_msg_ready      (bd_pcs_msg_ready),
      .bd_pcs_msg_wait       (bd_pcs_msg_wait),
      .bd_pcs_tx_beat        (bd_pcs_tx_beat),
      .bd_pcs_tx_beat_mark   (bd_pcs_tx_beat_mark),
      .bd_pcs_ev_msg_sent    (bd_pcs_ev_msg_sent),
      .bd_pcs_ev_cut         (bd_pcs_ev_cut),
      .bd_fcor_beat          (fcor_beat),
      .bd_fcor_beat_valid    (fcor_valid),
      .bd_fcor_beat_poison   (fcor_poison),
      .bd_fcor_beat_first    (fcor_first),
      .bd_fcor_beat_reseed   (fcor_reseed),
      .bd_fcor_beat_byp      (fcor_byp),
      .bd_fcor_beat_age      (fcor_age),
      .bd_fcor_byp_valid     (fcor_byp_valid),
      .bd_fcor_byp_bad       (fcor_byp_bad),
      .bd_fsyn_raw_sym       (raw_sym),
      .bd_fsyn_raw_valid     (raw_valid),
      .bd_fsyn_raw_cw_start  (raw_cw_start),
      .bd_fsyn_raw_cw_off    (raw_cw_off),
      .bd_lane_rx_cw_marker  (lane_cw_marker),
      .bd_lane_rx_align      (align),
      .bd_lane_rx_stamp_shift(stamp),
      .bd_pcs_rx_words       (rx_words),
      .bd_pcs_rx_ctrl        (rx_ctrl),
      .bd_pcs_rx_poison      (rx_poison),
      .bd_pcs_rx_valid       (rx_valid),
      .bd_pcs_rx_first       (rx_first),
      .bd_pcs_rx_byp         (rx_byp),
      .bd_pcs_rx_idle        (rx_idle),
      .bd_pcs_rx_age         (rx_age),
      .bd_pcs_rx_local_fault (rx_local_fault),
      .bd_pcs_rx_remote_fault(rx_remote_fault),
      .bd_pcs_snoop_valid    (snoop_valid),
      .bd_pcs_snoop_msg      (snoop_msg),
      .bd_pcs_ev_bad_block   (ev_bad_block),
      .bd_pcs_ev_msg_drop    (ev_msg_drop)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int cyc = 0;
  bit traffic_on = 0;

  // Controls of the directed phases
  bit offers_on = 0;
  bit reqs_hold = 0;
  int req_budget = -1;
  bit directed = 0;
  int dir_asked = 0;
  int dir_done = 0;
  bit dir_nack = 0;
  bit dir_urgent = 0;
  bit dir_replaces = 0;
  bit [47:0] dir_data = 0;
  int nacks_replaced = 0;
  bit owed_force = 0;
  bit owed_value = 0;
  bit fault_force = 0;
  bit fault_local_value = 0;
  bit remote_force = 0;
  bit fault_remote_value = 0;
  bit long_frames = 0;
  bit tail_phase = 0;
  bit dir_rx = 0;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20 || dir_rx) $display("FAIL cycle %0d: %s", cyc, what);
    end
  endtask

  // Beat roles in line order
  typedef struct {
    bit reseed;
    bit first;
    int cw;
  } role_t;

  function automatic role_t role_of(int k);
    role_t r;
    int per = 5 * MDL_MK_PERIOD - 1;
    int group = k / per;
    int rest = k % per;
    if (rest < 4) begin
      r.cw = group * MDL_MK_PERIOD;
      r.reseed = (rest == 0);
      r.first = (rest == 0);
    end else begin
      r.cw = group * MDL_MK_PERIOD + 1 + (rest - 4) / 5;
      r.reseed = 0;
      r.first = ((rest - 4) % 5 == 0);
    end
    return r;
  endfunction

  // Word stream from the MAC side
  typedef struct {
    bit [63:0] w;
    bit c;
  } word_t;
  word_t stream[$];
  int frames_made = 0;

  function automatic word_t mk_ctrl(bit [63:0] w);
    word_t x;
    x.w = w;
    x.c = 1;
    return x;
  endfunction

  task automatic make_frame();
    int len = long_frames ? $urandom_range(1200, 2000) : $urandom_range(64, 400);
    bit [47:0] st;
    int idles;
    st = {23'd0, 8'($urandom_range(0, 255)), 2'($urandom), 3'($urandom), 12'($urandom)};
    // Fill the ACK and ACK valid fields of START half the time, zero above them
    st[29:17] = $urandom_range(0, 1) ? 13'($urandom) : 13'd0;
    st[47:30] = 0;
    stream.push_back(mk_ctrl({mdl_check(st), st, 8'h02}));
    for (int i = 0; i < len / 8; i++) begin
      word_t d;
      d.w = {$urandom, $urandom};
      d.c = 0;
      stream.push_back(d);
    end
    case ($urandom_range(0, 19))
      0: stream.push_back(mk_ctrl(64'h3));
      1: stream.push_back(mk_ctrl(64'h4));
      default: begin
        bit [55:0] tail = {$urandom, $urandom};
        int n = len % 8;
        for (int k = n; k < 7; k++) tail[8*k+:8] = 0;
        stream.push_back(mk_ctrl({tail, 4'h0, 4'(8 + n)}));
      end
    endcase
    idles = $urandom_range(0, 9) < 7 ? $urandom_range(0, 2) : $urandom_range(3, 30);
    for (int i = 0; i < idles; i++) stream.push_back(mk_ctrl(64'h1));
    frames_made++;
  endtask

  // Requests and the MAC model
  int req_issued = 0;
  int beats_out = 0;
  int line_beats_used = 0;
  bit [1023:0] pipe_words;
  bit [15:0] pipe_ctrl;
  bit [3:0] pipe_mark;
  bit pipe_valid = 0;
  bit mtx_valid = 0;

  // Requests as the lanes make them, and the faults that the PCS sees with each. The PCS keeps a request
  // from the MAC when it will send the beat as fault or IDLE words.
  bit req_q = 0;
  bit lf_q = 0;
  bit rf_q = 0;
  bit pipe_mac = 0;
  bit pipe_lf = 0;
  bit pipe_rf = 0;
  bit mtx_lf = 0;
  bit mtx_rf = 0;

  typedef struct {
    int due;
    int fill;
    bit [63:0] w[16];
    bit c[16];
    bit lf;
    bit rf;
    bit [3:0] mark;
    role_t role;
  } tx_exp_t;
  tx_exp_t tx_exp[$];
  int mtx_beats = 0;

  // Message bookkeeping
  bit [63:0] exp_msgs[$];
  int exp_taken[$];
  bit [63:0] exp_nacks[$];
  int exp_ids[$];
  int exp_nack_ids[$];
  int msg_id_next = 0;
  int nack_id_next = 0;
  int nack_words_out = 0;
  int block_checks = 0;
  bit nack_corrupt[$];
  int nack_copies = 0;
  int nack_first_block = 0;
  int nack_gaps = 0;
  int msgs_sent = 0;
  int nacks_sent = 0;
  int slot_beats = 0;
  int pair_beats = 0;
  int acks_live = 0;
  int nacks_kept = 0;
  int others_kept = 0;

  // Transmitted beats kept for the line and the receiver
  typedef struct {
    bit [1027:0] beat;
    role_t role;
    bit [3:0] nack_blocks;
    int nack_index;
    bit [255:0] ks[4];
  } tx_beat_t;
  tx_beat_t line_q[$];
  tx_beat_t rx_pipe[$];

  // Scrambler model of the transmit check
  bit [57:0] tx_scr;
  localparam bit [57:0] SEED = 58'h2AA_5555_0F0F_33CC;

  always @(posedge clk) begin
    if (!rst_n) begin
      bd_lane_req <= 0;
      bd_lane_req_reseed <= 0;
      msg_valid <= 0;
      expected <= 0;
      msg_ack <= 0;
      pipe_valid <= 0;
      mtx_valid <= 0;
      bd_mtx_beat_ctrl <= 0;
      bd_mtx_beat <= 0;
      bd_mtx_beat_mark <= 0;
    end else begin
      role_t r;
      bit go;

      // Issue requests ahead of the line
      go = traffic_on && !reqs_hold && req_budget != 0 && (tail_phase || req_issued - line_beats_used < 24) &&
          ($urandom_range(0, 9) != 0);
      r = role_of(req_issued);
      bd_lane_req <= go;
      bd_lane_req_reseed <= go && r.reseed;
      if (go) req_issued++;
      if (go && req_budget > 0) req_budget--;

      // Form a beat one cycle after each request, as the MAC does
      if (pipe_valid && pipe_mac) begin
        if (bd_pcs_slot_req) slot_beats++;
        for (int w = 0; w < 16; w++) begin
          word_t x;
          if (bd_pcs_slot_req && w % 4 == 1) x = mk_ctrl(64'h7);
          else begin
            while (stream.size() < 2) make_frame();
            x = stream.pop_front();
          end
          pipe_words[64*w+:64] = x.w;
          pipe_ctrl[w] = x.c;
        end
        pipe_mark = 4'($urandom);
      end
      req_q <= bd_lane_req;
      lf_q <= local_fault_in;
      rf_q <= remote_fault_in;
      pipe_valid <= req_q;
      pipe_mac <= bd_pcs_req;
      pipe_lf <= lf_q;
      pipe_rf <= rf_q;
      mtx_valid <= pipe_valid;
      mtx_lf <= pipe_lf;
      mtx_rf <= pipe_rf;
      if (pipe_valid && pipe_mac) begin
        bd_mtx_beat <= pipe_words;
        bd_mtx_beat_ctrl <= pipe_ctrl;
        bd_mtx_beat_mark <= pipe_mark;
      end else begin
        bd_mtx_beat <= {16{64'h7}};
        bd_mtx_beat_ctrl <= 16'hFFFF;
        bd_mtx_beat_mark <= 0;
      end

      // Advance the receiver's E and pass it on a cycle later, as the retry unit does
      if ($urandom_range(0, 1999) == 0) expected <= 0;
      else if ($urandom_range(0, 1) == 0) expected <= expected + 12'($urandom_range(1, 3));
      msg_ack <= expected;
      ack_at[cyc] = msg_ack;
      ack_at.delete(cyc - 200);

      // Offer messages
      if (msg_valid && bd_pcs_msg_ready) begin
        if (msg_nack) begin
          // A NACK that waits for the slot debt is replaced by the next one
          if (directed && dir_replaces && exp_nacks.size() > 0) begin
            void'(exp_nacks.pop_back());
            void'(exp_nack_ids.pop_back());
            nacks_replaced++;
          end
          exp_nacks.push_back(mdl_msg(msg_taken));
          exp_nack_ids.push_back(nack_id_next++);
          nack_corrupt.push_back($urandom_range(0, 3) == 0);
        end else begin
          exp_msgs.push_back(mdl_msg(msg_taken));
          exp_ids.push_back(msg_id_next++);
          exp_taken.push_back(cyc);
        end
        if (directed && dir_done != dir_asked) dir_done++;
      end
      if (directed) begin
        // Directed offers stand until taken
        msg_valid <= dir_asked != dir_done;
        msg_nack <= dir_nack;
        msg_urgent <= dir_urgent;
        msg_data <= dir_data;
      end else if (!msg_valid || bd_pcs_msg_ready) begin
        // Random NACKs are first NACKs of a loss event, which always ask for slots
        automatic bit nack = $urandom_range(0, 5) == 0;
        msg_valid <= offers_on && $urandom_range(0, 39) == 0;
        msg_nack <= nack;
        msg_urgent <= nack || $urandom_range(0, 3) == 0;
        msg_data <= {$urandom, 12'($urandom), nack ? 4'h2 : ($urandom_range(0, 1) ? 4'h1 : 4'h3 + 4'($urandom_range(0, 1)))};
      end
    end
  end

  // Slot debt owed by the MAC, in runs
  always @(posedge clk) begin
    if (owed_force) slot_owed <= owed_value;
    else if ($urandom_range(0, 31) == 0) slot_owed <= $urandom_range(0, 3) == 0;
  end

  // Messages wait for IDLE words while one is offered or still held
  bit offered_d1 = 0;
  bit down_d1 = 0;
  int wait_checks = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      offered_d1 <= 0;
      down_d1 <= 0;
    end else begin
      if (offered_d1 && !down_d1) check(bd_pcs_msg_wait, "waiting message flagged to the MAC");
      if (!offered_d1 && exp_msgs.size() == 0) check(!bd_pcs_msg_wait, "no waiting message flagged when none is held");
      if (down_d1) check(!bd_pcs_msg_wait, "no waiting message flagged after a link drop");
      if (offered_d1 && bd_pcs_msg_wait) wait_checks++;
      offered_d1 <= msg_valid && !msg_nack;
      down_d1 <= local_fault_in || remote_fault_in;
    end
  end

  // Link drops empty the queue and drop every NACK, so each records which messages it removes
  typedef struct {
    int fill;
    int msg_cut;
    int nack_cut;
  } flush_t;
  flush_t flush_q[$];
  int link_drops = 0;
  int flushed_msgs = 0;
  int flushed_nacks = 0;
  int down_offers = 0;
  always @(posedge clk) begin
    if (rst_n && (local_fault_in || remote_fault_in)) begin
      flush_t f;
      f.fill = cyc;
      f.msg_cut = msg_id_next;
      f.nack_cut = nack_id_next;
      flush_q.push_back(f);
      check(!bd_pcs_msg_ready, "no message taken while the link is down");
      if (msg_valid) down_offers++;
    end
  end

  function automatic void apply_flush(int fill);
    while (flush_q.size() > 0 && flush_q[0].fill <= fill) begin
      while (exp_ids.size() > 0 && exp_ids[0] < flush_q[0].msg_cut) begin
        void'(exp_msgs.pop_front());
        void'(exp_ids.pop_front());
        void'(exp_taken.pop_front());
        flushed_msgs++;
      end
      while (exp_nack_ids.size() > 0 && exp_nack_ids[0] < flush_q[0].nack_cut) begin
        void'(exp_nacks.pop_front());
        void'(exp_nack_ids.pop_front());
        nack_copies = 0;
        flushed_nacks++;
      end
      void'(flush_q.pop_front());
    end
  endfunction

  // Fault inputs
  int fault_timer = 0;
  always @(posedge clk) begin
    if (!rst_n || !traffic_on) begin
      local_fault_in  <= 0;
      remote_fault_in <= 0;
    end else begin
      fault_timer++;
      if (fault_force) local_fault_in <= fault_local_value;
      if (remote_force) remote_fault_in <= fault_remote_value;
      if (fault_timer == 3000) local_fault_in <= 1;
      if (fault_timer == 3060) local_fault_in <= 0;
      if (fault_timer == 6000) remote_fault_in <= 1;
      if (fault_timer == 6050) remote_fault_in <= 0;
    end
  end

  // Record what the transmitter must send
  always @(posedge clk) begin
    if (rst_n && mtx_valid) begin
      tx_exp_t e;
      e.due = cyc + TX_LAT;
      e.fill = cyc;
      for (int w = 0; w < 16; w++) begin
        e.w[w] = bd_mtx_beat[64*w+:64];
        e.c[w] = bd_mtx_beat_ctrl[w];
      end
      e.lf = mtx_lf;
      e.rf = mtx_rf;
      e.mark = bd_mtx_beat_mark;
      e.role = role_of(mtx_beats);
      mtx_beats++;
      tx_exp.push_back(e);
    end
  end

  // Frames in the words sent. A frame open when a beat goes out as fault or IDLE words is cut, the first
  // word of that beat is an ERROR word that ends it, and the words of it that the MAC still delivers, its
  // data words and its closing word, leave as IDLE.
  bit mac_open = 0;
  bit mac_cut = 0;
  bit line_frame = 0;
  int line_start_at = -100;
  int cuts_expected = 0;
  int cut_pulses = 0;
  int cut_words = 0;
  int frames_whole = 0;
  int cut_errors = 0;

  // Frames as the partner's receiver delimits them, where FAULT words end a frame as well
  bit view_open = 0;
  int view_left_open = 0;
  int view_start_inside = 0;
  int view_outside = 0;

  function automatic bit closes_frame(bit c, bit [63:0] w);
    return c && (w[3:0] >= 4'h8 || w[3:0] == 4'h3 || w[3:0] == 4'h4);
  endfunction

  always @(posedge clk) begin
    if (rst_n && bd_pcs_ev_cut) cut_pulses++;
  end

  // Notice to the MAC ahead of every NACK slot request. A full notice ends as the request rises.
  int notice_run = 0;
  int notice_cycles = 0;
  int notices = 0;
  int down_at = -100;
  bit notice_done = 0;
  bit slot_req_d1 = 0;
  int slot_rises = 0;
  int slot_rises_noticed = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      notice_run = 0;
      notice_done = 0;
      slot_req_d1 = 0;
    end else begin
      if (local_fault_in || remote_fault_in) begin
        down_at = cyc;
        notice_done = 0;
      end
      if (bd_pcs_slot_req && !slot_req_d1) begin
        slot_rises++;
        if (notice_run >= NACK_NOTICE) slot_rises_noticed++;
      end
      if (bd_pcs_slot_notice) begin
        notice_run++;
        notice_cycles++;
      end else begin
        if (notice_run > 0 && cyc - down_at > 2) begin
          check(notice_run == NACK_NOTICE && bd_pcs_slot_req,
                $sformatf("NACK notice held %0d cycles until the slot request rises (%0d cycles, request %0d)", NACK_NOTICE, notice_run,
                          bd_pcs_slot_req));
          notice_done = 1;
          notices++;
        end
        notice_run = 0;
      end
      slot_req_d1 = bd_pcs_slot_req;
    end
  end

  // Check each transmitted beat against the model
  always @(posedge clk) begin
    if (tail_phase) tx_exp.delete();
    else if (rst_n && tx_exp.size() > 0 && tx_exp[0].due == cyc) begin
      automatic tx_exp_t e = tx_exp.pop_front();
      tx_beat_t tb;
      automatic bit ok = 1;
      automatic int beat_msgs = 0;
      automatic int block_msgs[4] = '{0, 0, 0, 0};
      automatic bit cut_exp[16];
      automatic bit format_ok = 1;
      automatic bit cut_first = (e.lf || e.rf) && mac_open;
      apply_flush(e.fill);
      for (int w = 0; w < 16; w++) begin
        automatic bit opens = e.c[w] && e.w[w][3:0] == 4'h2;
        automatic bit closes = closes_frame(e.c[w], e.w[w]);
        cut_exp[w] = !e.lf && !e.rf && mac_cut && !opens && (!e.c[w] || closes);
        if (!e.lf && !e.rf) begin
          if (opens || closes) mac_cut = 0;
          if (opens) mac_open = 1;
          else if (closes) mac_open = 0;
        end
      end
      if (e.lf || e.rf) begin
        if (mac_open) cuts_expected++;
        mac_cut |= mac_open;
        mac_open = 0;
        line_frame = 0;
      end
      tb.beat = bd_pcs_tx_beat;
      tb.role = e.role;
      tb.nack_blocks = 0;
      tb.nack_index = exp_nack_ids.size() > 0 ? exp_nack_ids[0] : 0;
      if (e.role.reseed) tx_scr = SEED;
      check(bd_pcs_tx_beat_mark == e.mark, "time stamp marks follow the beat");
      for (int q = 0; q < 4; q++) begin
        automatic bit [256:0] blk = bd_pcs_tx_beat[257*q+:257];
        automatic bit [255:0] ks = mdl_keystream(tx_scr);
        mdl_dec_t d;
        tb.ks[q] = ks;
        blk[256:1] = blk[256:1] ^ ks;
        d = mdl_decode(blk);
        check(!d.invalid && d.bad == 0 && d.drop == 0, "transmitted block decodes cleanly");
        for (int k = 0; k < 4; k++) begin
          automatic int w = 4 * q + k;
          automatic bit free = e.c[w] && (e.w[w][3:0] == 1 || e.w[w][3:0] == 7);

          // Follow the frames on the line
          if (!e.lf && !e.rf) begin
            if (!d.c[k]) format_ok &= line_frame;
            else if (d.w[k][3:0] == 4'h2) begin
              format_ok &= !line_frame;
              line_frame = 1;
              line_start_at = cyc;
            end else if (closes_frame(1, d.w[k])) begin
              format_ok &= line_frame;
              if (line_frame) frames_whole++;
              line_frame = 0;
            end
          end

          // Follow the frames at the receiver
          if (!d.c[k]) begin
            if (!view_open) view_outside++;
          end else if (d.w[k][3:0] == 4'h2) begin
            if (view_open) view_start_inside++;
            view_open = 1;
          end else if (closes_frame(1, d.w[k]) || d.w[k][3:0] == 4'h6) begin
            view_open = 0;
          end

          if (cut_first && w == 0) begin
            ok &= d.c[k] && d.w[k] == 64'h3;
            if (d.c[k] && d.w[k] == 64'h3) cut_errors++;
          end else if (e.lf) begin
            ok &= d.c[k] && d.w[k] == 64'h206;
          end else if (e.rf) begin
            ok &= d.c[k] && d.w[k] == 64'h1;
          end else if (cut_exp[w]) begin
            ok &= d.c[k] && d.w[k] == 64'h1;
            cut_words++;
          end else if (!free) begin
            ok &= (d.c[k] == e.c[w]) && (d.w[k] == e.w[w]);
          end else if (d.c[k] && d.w[k] == 64'h1) begin
          end else if (d.c[k] && d.w[k][3:0] == 5 && d.w[k][11:8] == 2) begin
            automatic bit is_front = exp_nacks.size() > 0 && d.w[k] == exp_nacks[0];
            check(is_front && k == 1, "NACK copy in word 1 and in order");
            block_msgs[q]++;
            nack_words_out++;
            if (is_front) begin
              if (d.w[k][23:12] != ack_at[e.fill-1]) nacks_kept++;

              // Every copy after the first stands in the block after the one before
              if (nack_copies == 0) begin
                check(notice_done, "first NACK copy follows a full notice");
                notice_done = 0;
                nack_first_block = 4 * beats_out + q;
              end else begin
                check(4 * beats_out + q == nack_first_block + nack_copies,
                      $sformatf("NACK copy %0d in block %0d after the first copy, expected %0d", nack_copies + 1,
                                4 * beats_out + q - nack_first_block, nack_copies));
                if (4 * beats_out + q != nack_first_block + nack_copies) begin
                  nack_gaps++;
                  nack_first_block = 4 * beats_out + q - nack_copies;
                end
              end
              nack_copies++;
              tb.nack_blocks[q] = 1;
              tb.nack_index = exp_nack_ids[0];
              if (nack_copies == 32) begin
                void'(exp_nacks.pop_front());
                void'(exp_nack_ids.pop_front());
                nack_copies = 0;
                nacks_sent++;
              end
            end
          end else if (d.c[k] && d.w[k][3:0] == 5) begin
            // A queued ACK_CREDIT leaves with the E of the cycle before the fill, unless it was
            // taken in that cycle
            automatic bit [63:0] want = exp_msgs.size() > 0 ? exp_msgs[0] : 64'h0;
            if (want[11:8] == 4'h1 && exp_taken[0] < e.fill - 1) begin
              automatic bit [47:0] live = want[55:8];
              live[15:4] = ack_at[e.fill-1];
              if (live != want[55:8]) acks_live++;
              want = mdl_msg(live);
            end else if (want[11:8] != 4'h1 && exp_msgs.size() > 0 && want[23:12] != ack_at[e.fill-1]) begin
              others_kept++;
            end
            check(d.w[k][63:56] == mdl_check(d.w[k][55:8]), "message check field good");
            check(exp_msgs.size() > 0 && d.w[k] == want, "message in order with the current E");
            if (exp_msgs.size() > 0) begin
              void'(exp_msgs.pop_front());
              void'(exp_ids.pop_front());
              void'(exp_taken.pop_front());
            end
            block_msgs[q]++;
            msgs_sent++;
            beat_msgs++;
          end else ok = 0;
        end
      end
      check(ok, $sformatf("transmitted words match the MAC beat (lf %0d rf %0d cut %0d)", e.lf, e.rf, cut_first));
      if ((e.lf || e.rf) && view_open) view_left_open++;
      check(!((e.lf || e.rf) && view_open), "no frame open at the receiver after a beat of fault or IDLE words");
      check(format_ok, "data and closing words only inside a frame, START only between frames");
      check(beat_msgs <= 3, "at most three queued messages a beat");
      for (int q = 0; q < 4; q++) begin
        check(block_msgs[q] <= 1, $sformatf("at most one message word in block %0d", q));
        block_checks++;
      end
      if (beat_msgs >= 2) pair_beats++;
      beats_out++;
      line_q.push_back(tb);
      rx_pipe.push_back(tb);
    end else if (rst_n && tx_exp.size() > 0) begin
      check(tx_exp[0].due > cyc, "transmit latency");
    end
  end

  // Receive path fed from the transmitter
  bit [57:0] rx_scr;
  bit rx_ok = 0;
  typedef struct {
    int due;
    bit [63:0] w[16];
    bit c[16];
    bit [3:0] poison;
    bit first;
    bit byp;
    bit [11:0] age;
    int bad;
    int drop;
    bit fault;
    int inject;
  } rx_exp_t;
  rx_exp_t rx_exp[$];
  int align_timer = 0;
  int corrupted = 0;
  int starts_kept = 0;
  int bad_counted = 0;
  bit remote_d1 = 0;
  int align_low_at = -1000;
  int rx_beats = 0;
  int idle_beats = 0;
  int fault_beats = 0;
  int remote_seen = 0;

  // Word actions expected in each cycle. Those of a bypass beat come VERDICT_WAIT cycles after
  // its decode, and only when its codeword's verdict is good.
  typedef struct {
    int bad;
    int drop;
    bit fault;
  } act_t;
  act_t act_exp[int];

  // Codeword mode and bypass verdict of the presented beats
  bit pres_byp = 0;
  bit pres_bad = 0;
  bit mode_next = 0;
  bit mode_set = 0;
  int byp_last = -100;
  int verdict_at = -1;
  bit verdict_bad_next = 0;
  int beat_in_cw = 0;
  int inject_beat = 0;
  bit [57:0] pres_scr;
  logic fcor_cw_bad;
  logic [1:0] fcor_inject;
  int byp_cws = 0;
  int byp_cws_bad = 0;

  // Controls of the directed receive phases
  bit force_byp = 0;
  bit force_fec = 0;
  int byp_bad_pct = 30;
  bit inject_fault = 0;
  int inject_bad = 0;
  int fault_injected = 0;
  int remote_rises = 0;

  // Build a block from plain words and scramble it
  function automatic bit [256:0] scrambled_block(bit [63:0] w[4], bit c[4], bit [255:0] ks);
    bit [256:0] blk = mdl_encode(w, c);
    blk[256:1] = blk[256:1] ^ ks;
    return blk;
  endfunction

  function automatic bit [63:0] start_word(bit good);
    bit [47:0] st = {18'd0, 13'($urandom), 2'($urandom), 3'($urandom), 12'($urandom)};
    bit [7:0] chk = mdl_check(st);
    if (!good) chk ^= 8'(1 << $urandom_range(0, 7));
    return {chk, st, 8'h02};
  endfunction

  // A bad word of type 0, type 7 or a START with a failed check
  function automatic bit [63:0] bad_word(int kind);
    case (kind % 3)
      0: return {$urandom, 24'($urandom), 8'h00};
      1: return 64'h7;
      default: return start_word(0);
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fcor_valid <= 0;
      fcor_reseed <= 0;
      fcor_first <= 0;
      fcor_poison <= 0;
      fcor_byp <= 0;
      fcor_age <= 0;
      fcor_beat <= 0;
      fcor_byp_valid <= 0;
      fcor_byp_bad <= 0;
      fcor_cw_bad <= 0;
      fcor_inject <= 0;
      align <= 0;
    end else begin
      align_timer++;
      align <= traffic_on && !(align_timer > 4000 && align_timer < 4100);

      // Model the beat that is presented now
      if (fcor_valid) begin
        rx_exp_t e;
        automatic bit known = align && (rx_ok || fcor_reseed);
        e.due = cyc + RX_LAT;
        e.first = fcor_first;
        e.byp = fcor_byp;
        e.age = fcor_age;
        e.bad = 0;
        e.drop = 0;
        e.fault = 0;
        if (fcor_reseed) rx_scr = SEED;
        for (int q = 0; q < 4; q++) begin
          automatic bit [256:0] blk = fcor_beat[257*q+:257];
          automatic bit [255:0] ks = mdl_keystream(rx_scr);
          mdl_dec_t d;
          blk[256:1] = blk[256:1] ^ ks;
          d = mdl_decode(blk);
          for (int k = 0; k < 4; k++) begin
            e.w[4*q+k] = known ? d.w[k] : 64'h3;
            e.c[4*q+k] = known ? d.c[k] : 1;
          end
          e.poison[q] = !known || d.invalid || fcor_poison;
          if (known && !fcor_poison) begin
            e.bad += d.bad + int'(d.invalid);
            e.drop += d.drop;
            e.fault |= d.fault;
          end
        end
        e.inject = fcor_inject;
        if (!fcor_byp || !fcor_cw_bad) begin
          automatic int at = fcor_byp ? e.due + VERDICT_WAIT : e.due;
          automatic act_t a = act_exp.exists(at) ? act_exp[at] : '{0, 0, 0};
          a.bad += e.bad;
          a.drop += e.drop;
          a.fault |= e.fault;
          act_exp[at] = a;
        end
        if (!align) rx_ok = 0;
        else if (fcor_reseed) rx_ok = 1;
        rx_exp.push_back(e);
      end else if (!align) rx_ok = 0;
      lf_expect <= !(align && rx_ok);

      // Drive the bypass verdict of the current codeword 2 to 4 cycles after its first beat
      fcor_byp_valid <= verdict_at == cyc;
      fcor_byp_bad   <= verdict_at == cyc && verdict_bad_next;

      // Present the next transmitted beat after the pipe
      if (rx_pipe.size() > PIPE) begin
        automatic tx_beat_t b = rx_pipe[0];
        automatic bit go;
        if (b.role.first && !mode_set) begin
          mode_next = force_byp ? 1 : force_fec ? 0 : $urandom_range(0, 3) == 0 ? !pres_byp : pres_byp;
          mode_set  = 1;
        end

        // Leave the FEC path idle while bypass actions wait, as the decoder does when it leaves bypass
        go = !(b.role.first && !mode_next && cyc - byp_last <= VERDICT_WAIT);
        if (go) begin
          automatic bit [1027:0] beat = b.beat;
          automatic bit [255:0] ks[4];
          automatic bit [1:0] inject = 0;
          void'(rx_pipe.pop_front());
          if (b.role.first) begin
            pres_byp = mode_next;
            mode_set = 0;
            beat_in_cw = 0;
            inject_beat = $urandom_range(0, 3);
            if (pres_byp) begin
              pres_bad = $urandom_range(0, 99) < byp_bad_pct;
              verdict_at = cyc + $urandom_range(2, 4);
              verdict_bad_next = pres_bad;
              byp_cws++;
              if (pres_bad) byp_cws_bad++;
            end
          end else begin
            beat_in_cw++;
          end
          if (b.role.reseed) pres_scr = SEED;
          for (int q = 0; q < 4; q++) ks[q] = mdl_keystream(pres_scr);

          if (!dir_rx && $urandom_range(0, 14) == 0) begin
            automatic int n = $urandom_range(1, 3);
            for (int i = 0; i < n; i++) beat[$urandom_range(0, 1027)] ^= 1;
            corrupted++;
          end

          // Put a remote fault word into block 2 of one beat of a bypass codeword
          if (inject_fault && pres_byp && beat_in_cw == inject_beat) begin
            automatic bit [63:0] w[4] = '{64'h206, 64'h1, 64'h1, 64'h1};
            automatic bit c[4] = '{1, 1, 1, 1};
            beat[257*2+:257] = scrambled_block(w, c, ks[2]);
            fault_injected++;
          end

          // Put a bad word ahead of a TERM and the next START in every block, or bad words only
          if (inject_bad > 0 && !pres_byp) begin
            for (int q = 0; q < 4; q++) begin
              automatic bit [63:0] w[4];
              automatic bit c[4];
              if (inject_bad > 1) begin
                w = '{bad_word(q), {$urandom, $urandom}, 64'h8, start_word(1)};
                c = '{1, 0, 1, 1};
              end else begin
                for (int k = 0; k < 4; k++) begin
                  w[k] = bad_word(q + k);
                  c[k] = 1;
                end
              end
              beat[257*q+:257] = scrambled_block(w, c, ks[q]);
            end
            inject = inject_bad > 1 ? 1 : 2;
            inject_bad--;
          end

          fcor_valid <= 1;
          fcor_beat <= beat;
          fcor_reseed <= b.role.reseed;
          fcor_first <= b.role.first;
          fcor_poison <= !pres_byp && !dir_rx && $urandom_range(0, 19) == 0;
          fcor_byp <= pres_byp;
          fcor_cw_bad <= pres_byp && pres_bad;
          fcor_inject <= inject;
          fcor_age <= 12'($urandom);
          if (pres_byp) byp_last = cyc;
        end else begin
          fcor_valid <= 0;
          fcor_reseed <= 0;
        end
      end else begin
        fcor_valid <= 0;
        fcor_reseed <= 0;
      end
    end
  end

  // Check the idle flag against the beat it comes with
  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit idle = rx_ctrl == '1 && rx_poison == 0 && !rx_first && !rx_byp;
      for (int w = 0; w < 16; w++) idle &= rx_words[64*w+:64] == 64'h1;
      check(rx_idle == idle, "idle flag marks exactly the beats of IDLE words alone");
      if (idle) idle_beats++;
    end
  end

  // Compare receiver output
  always @(posedge clk) begin
    if (tail_phase) rx_exp.delete();
    else if (rst_n && rx_exp.size() > 0 && rx_exp[0].due == cyc) begin
      automatic rx_exp_t e = rx_exp.pop_front();
      automatic bit ok = rx_valid;
      for (int w = 0; w < 16; w++) begin
        ok &= rx_words[64*w+:64] == e.w[w];
        ok &= rx_ctrl[w] == e.c[w];
      end
      check(ok, "received words match the model");
      check(rx_poison == e.poison, $sformatf("poison %h expected %h", rx_poison, e.poison));
      check(rx_first == e.first && rx_byp == e.byp && rx_age == e.age, "side band follows the beat");
      if (e.inject == 1) begin
        check(rx_poison == 0, "no block poisoned beside a bad word");
        for (int q = 0; q < 4; q++) begin
          check(rx_words[64*(4*q)+:64] == MDL_POISON_WORD && rx_words[64*(4*q+3)+:4] == 4'h2,
                "bad word made a poisoned ERROR word and the START behind it delivered");
          if (rx_words[64*(4*q+3)+:4] == 4'h2 && rx_poison[q] == 0) starts_kept++;
        end
      end
      rx_beats++;
    end else if (rst_n && rx_exp.size() > 0) begin
      check(rx_exp[0].due > cyc && !rx_valid, "receive latency");
    end
    if (rst_n && rx_remote_fault) remote_seen++;

    // Word actions and remote fault, cycle by cycle
    if (tail_phase) act_exp.delete();
    else if (rst_n) begin
      automatic act_t a = act_exp.exists(cyc) ? act_exp[cyc] : '{0, 0, 0};
      act_exp.delete(cyc);
      check(ev_bad_block == 5'(a.bad) && ev_msg_drop == 5'(a.drop),
            $sformatf("bad word and drop counts %0d and %0d, expected %0d and %0d", ev_bad_block, ev_msg_drop,
                      a.bad, a.drop));
      if (a.fault && cyc - align_low_at > 12) check(rx_remote_fault, "remote fault raised by an accepted fault word");
      if (rx_remote_fault && !remote_d1) begin
        remote_rises++;
        check(a.fault, "remote fault raised only by a fault word of an accepted beat");
      end
      if (a.fault) fault_beats++;
      bad_counted += int'(ev_bad_block);
    end
    remote_d1 = rx_remote_fault;
    if (!align) align_low_at = cyc;
    if (rst_n && cyc > 10 && !tail_phase) check(rx_local_fault == lf_expect, "local fault until aligned and seeded");
  end

  // Build the raw line from transmitted beats
  bit [9:0] sym_q[$];
  int cw_starts[$];
  bit cw_marks[$];
  int stream_pos = 0;
  int cw_made = 0;
  bit line_on = 0;
  int copy_key[$];
  int copy_line[$];
  int copy_nack[$];
  bit line_seen[int];
  bit armed = 0;
  int armed_from = 0;
  bit nack_reported[int];
  int nack_first_due[int];
  int nack_bad_total = 0;
  int snoop_reports = 0;

  int marker_nacks = 0;

  // Bit shift and whole cycles of skew of each lane, as the lane unit gives them
  int lane_shift[8] = '{40, 40, 40, 40, 45, 45, 45, 45};
  int lane_count[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
  int close_lines;

  // Raw lines from a lane cycle to the last raw line that can hold one of its bits
  // A bit of cycle k at aligned bit b is in the aligned word of line k plus its lane's count, one
  // line later when b plus the shift is under 125, because the aligned word then took it from the
  // older word of its pair. A lane word that ends 5 bits into a symbol finishes that symbol in the
  // next raw line.
  function automatic int lines_to_close();
    int most = 0;
    for (int lane = 0; lane < 8; lane++) begin
      for (int b = 0; b < 125; b++) begin
        for (int split = 0; split < 2; split++) begin
          automatic int lines = lane_count[lane] + int'(b + lane_shift[lane] < 125) + int'(split == 1 && b >= 120);
          if (lines > most) most = lines;
        end
      end
    end
    return most;
  endfunction

  task automatic set_lanes(int shift[8], int count[8]);
    for (int lane = 0; lane < 8; lane++) begin
      lane_shift[lane] = shift[lane];
      lane_count[lane] = count[lane];
      stamp[9*lane+:9] <= {2'(count[lane]), 7'(shift[lane])};
    end
    close_lines = lines_to_close();
  endtask

  initial begin
    for (int lane = 0; lane < 8; lane++) stamp[9*lane+:9] = {2'(lane_count[lane]), 7'(lane_shift[lane])};
    close_lines = lines_to_close();
  end

  // Lane cycle, counted in raw lines, in which bit t of stream symbol x arrived
  // Codewords start at multiples of 8 stream symbols, so symbol x is symbol x / 8 of lane x mod 8.
  // A raw line holds the symbols whose last bit is in the lane words of its cycle. A lane with 13
  // symbols in the line has a word that ends with its last symbol, and one with 12 has a word that
  // ends 5 bits into the next symbol.
  function automatic int arrival_cycle(int x, int t);
    int line = x / 100;
    int lane = x % 8;
    int in_line = 0;
    int last_sym = 0;
    int word_end;
    int word_line = line;
    int b;
    for (int y = 100 * line; y < 100 * line + 100; y++) begin
      if (y % 8 == lane) begin
        in_line++;
        last_sym = y / 8;
      end
    end
    word_end = 10 * last_sym + (in_line == 13 ? 9 : 14);
    b = 10 * (x / 8) + t - (word_end - 124);
    if (b < 0) begin
      word_line = line - 1;
      b += 125;
    end
    return word_line - lane_count[lane] - int'(b + lane_shift[lane] < 125);
  endfunction

  // Arrival cycle and raw line of the last bit of word 1 of block r
  function automatic int word1_cycle(int base, int r);
    return arrival_cycle(base + (257 * r + 128) / 10, (257 * r + 128) % 10);
  endfunction

  function automatic int word1_line(int base, int r);
    return (base + (257 * r + 128) / 10) / 100;
  endfunction

  // NACKs put straight into the raw line, by the lane cycle that completes their word 1
  int snoop_inject = 0;
  bit [7:0] snoop_event_base = 8'd200;
  bit [47:0] inj_cycle_msgs[int][$];
  int inj_cycle_lines[int][$];
  bit inj_known[bit [47:0]];
  bit [47:0] inj_due[int][$];
  int inj_cycles = 0;
  int inj_multi = 0;
  int inj_newest = 0;
  int inj_empty = 0;
  bit snoop_exact = 0;
  int snoop_extra = 0;
  bit [47:0] last_report = 0;
  bit last_reported = 0;

  function automatic void note_injected(int base, int r, bit [47:0] data);
    automatic int key = word1_cycle(base, r);
    inj_cycle_msgs[key].push_back(data);
    inj_cycle_lines[key].push_back(word1_line(base, r));
    inj_known[data] = 1;
  endfunction

  // The newest of several loss-event numbers that is not the last expected report, the earlier block on a tie
  function automatic bit newest_nack(bit [47:0] msgs[$], output bit [47:0] best);
    bit found = 0;
    for (int i = 0; i < msgs.size(); i++) begin
      automatic bit [7:0] ahead = msgs[i][23:16] - best[23:16];
      if (last_reported && msgs[i] == last_report) continue;
      if (!found || (ahead >= 1 && ahead <= 127)) best = msgs[i];
      found = 1;
    end
    return found;
  endfunction

  // Build an unscrambled block with a checked NACK in word 1
  function automatic bit [256:0] plain_nack_block();
    bit [63:0] w[4];
    bit c[4];
    bit [47:0] data = {$urandom, 16'($urandom)};
    data[3:0] = 4'h2;
    w[0] = {$urandom, $urandom};
    w[1] = mdl_msg(data);
    w[2] = {$urandom, $urandom};
    w[3] = {$urandom, $urandom};
    c = '{0, 1, 0, 0};
    return mdl_encode(w, c);
  endfunction

  // NACK pairs in word 1 of blocks r and r + 1
  // Pairs are placed where both heads end in one line and the first begins in the line before,
  // or, for lane cycles, where the two words end in one lane cycle and two raw lines or in two
  // lane cycles and one raw line.
  int pair_codewords = 0;
  bit pair_by_cycle = 0;
  int pairs_placed = 0;
  int pair_case[2] = '{0, 0};
  int pair_kind[4] = '{0, 0, 0, 0};
  int pair_last_key = -1000;
  int beat3_base = -10000;
  localparam bit [47:0] BEAT3_OLDER = {24'd0, 8'd237, 12'd1533, 4'h2};
  localparam bit [47:0] BEAT3_NEWER = {24'd0, 8'd238, 12'd1532, 4'h2};

  typedef struct {
    bit [47:0] older;
    bit [47:0] newer;
    bit one_cycle;
    bit one_line;
    int older_taken;
    int newer_taken;
  } pair_t;
  pair_t pairs[$];
  int pair_of[bit [47:0]];

  // Tell whether block r begins its head in one line and block r + 1 ends its head in the next,
  // apart from the lane cycles of the last pair
  function automatic bit head_pair_at(int base, int r);
    int first = base + (257 * r) / 10;
    int last = base + (257 * r + 128) / 10;
    int next_last = base + (257 * (r + 1) + 128) / 10;
    return first / 100 != last / 100 && next_last / 100 == last / 100 &&
        word1_cycle(base, r) > pair_last_key + 1 && word1_cycle(base, r + 1) > pair_last_key + 1;
  endfunction

  // Tell whether the words of blocks r and r + 1 split one way between lane cycles and the other
  // way between raw lines, apart from the lane cycles of the last pair
  function automatic bit cycle_pair_at(int base, int r);
    int key0 = word1_cycle(base, r);
    int key1 = word1_cycle(base, r + 1);
    bit one_cycle = key0 == key1;
    bit one_line = word1_line(base, r) == word1_line(base, r + 1);
    return one_cycle != one_line && key0 > pair_last_key + 1 && key1 > pair_last_key + 1;
  endfunction

  // Choose the two payloads of a pair, older first or newer first
  function automatic void pair_messages(int base, int r, output bit [47:0] first, output bit [47:0] second);
    bit [47:0] older = {24'd0, 8'($urandom), 12'($urandom), 4'h2};
    bit [47:0] newer = older;
    bit swap = $urandom_range(0, 1);
    pair_t p;
    int key0 = word1_cycle(base, r);
    int key1 = word1_cycle(base, r + 1);
    newer[23:16] = older[23:16] + 8'd1;
    newer[15:4] = older[15:4] - 12'd1;

    // Use fixed numbers in blocks 0 and 1 of beat 3 where they end in one lane cycle and two raw
    // lines, or in the line mode where block 0 ends 13 bits into a line, once in each order. The
    // second use waits 40 lines, so that the snoop no longer holds the first as its last report.
    if (r == 12 && (pair_by_cycle ? key0 == key1 : base % 100 == 80) && (pair_case[0] == 0 || pair_case[1] == 0) &&
        base - beat3_base >= 4000) begin
      older = BEAT3_OLDER;
      newer = BEAT3_NEWER;
      swap = pair_case[0] > pair_case[1];
      pair_case[int'(swap)]++;
      beat3_base = base;
    end
    first = swap ? newer : older;
    second = swap ? older : newer;
    p.older = older;
    p.newer = newer;
    p.one_cycle = key0 == key1;
    p.one_line = word1_line(base, r) == word1_line(base, r + 1);
    p.older_taken = 0;
    p.newer_taken = 0;
    pair_kind[2*int'(p.one_cycle)+int'(p.one_line)]++;
    pair_of[older] = pairs.size();
    pair_of[newer] = pairs.size();
    pairs.push_back(p);
    pair_last_key = key0 > key1 ? key0 : key1;
  endfunction

  task automatic build_codeword();
    bit [5139:0] bits;
    int base = stream_pos + sym_q.size();
    bit marker = (cw_made % MDL_MK_PERIOD) == 0;
    int nb = marker ? 4 : 5;
    bit [47:0] pair_msg[20];
    bit pair_on[20];
    for (int r = 0; r < 20; r++) pair_on[r] = 0;
    if (pair_codewords > 0) begin
      for (int r = marker ? 4 : 0; r < 19; r++) begin
        if (!pair_on[r] && (pair_by_cycle ? cycle_pair_at(base, r) : head_pair_at(base, r))) begin
          pair_messages(base, r, pair_msg[r], pair_msg[r+1]);
          pair_on[r] = 1;
          pair_on[r+1] = 1;
          pairs_placed++;
        end
      end
      pair_codewords--;
    end
    for (int b = 0; b < 5; b++) begin
      bit [1027:0] beat;
      if (marker && b == 0) begin
        // Fill the marker area with plain NACK blocks half the time, which the snoop must skip
        if ($urandom_range(0, 1) == 0) begin
          for (int q = 0; q < 4; q++) beat[257*q+:257] = plain_nack_block();
          marker_nacks++;
        end else begin
          for (int i = 0; i < 1028; i++) beat[i] = 1'($urandom);
        end
      end else begin
        tx_beat_t t = line_q.pop_front();
        beat = t.beat;

        // Put NACKs with different loss-event numbers into word 1 of the four blocks
        if (snoop_inject > 0) begin
          // Keep the numbers of neighbouring beats within 127 of each other, because a lane
          // cycle can take words of two beats and numbers further apart have no newest
          automatic bit [7:0] event_base = snoop_event_base + 8'($urandom_range(0, 40));
          automatic int order[4] = '{1, 3, 2, 4};
          order.shuffle();
          for (int q = 0; q < 4; q++) begin
            automatic bit [63:0] w[4];
            automatic bit c[4] = '{0, 1, 0, 0};
            automatic bit [47:0] data = {$urandom, 16'($urandom)};
            automatic int r = 4 * b + q;
            data[3:0] = 4'h2;
            data[23:16] = event_base + 8'(order[q]);
            w = '{{$urandom, $urandom}, mdl_msg(data), {$urandom, $urandom}, {$urandom, $urandom}};
            t.nack_blocks[q] = 0;
            beat[257*q+:257] = scrambled_block(w, c, t.ks[q]);
            note_injected(base, r, data);
          end
          snoop_event_base = snoop_event_base + 8'd8;
          snoop_inject--;
        end

        // Put the NACK pairs into word 1 of their blocks
        for (int q = 0; q < 4; q++) begin
          automatic int r = 4 * b + q;
          if (pair_on[r]) begin
            automatic bit [63:0] w[4] = '{{$urandom, $urandom}, mdl_msg(pair_msg[r]), {$urandom, $urandom}, {$urandom, $urandom}};
            automatic bit c[4] = '{0, 1, 0, 0};
            t.nack_blocks[q] = 0;
            beat[257*q+:257] = scrambled_block(w, c, t.ks[q]);
            note_injected(base, r, pair_msg[r]);
          end
        end
        for (int q = 0; q < 4; q++) begin
          if (t.nack_blocks[q]) begin
            int r = 4 * b + q;
            if (nack_corrupt[t.nack_index]) beat[257*q+121+$urandom_range(0, 7)] ^= 1;
            else begin
              copy_key.push_back(word1_cycle(base, r));
              copy_line.push_back(word1_line(base, r));
              copy_nack.push_back(t.nack_index);
            end
          end
        end
      end
      bits[1028*b+:1028] = beat;
    end
    for (int s = 0; s < 544; s++) sym_q.push_back(s < 514 ? bits[10*s+:10] : 10'($urandom));
    cw_starts.push_back(base);
    cw_marks.push_back(marker);
    cw_made++;
    line_beats_used += nb;
  endtask

  function automatic bit cw_in_line(int line, output int off, output bit mk);
    for (int i = 0; i < cw_starts.size(); i++) begin
      if (cw_starts[i] >= 100 * line && cw_starts[i] < 100 * line + 100) begin
        off = cw_starts[i] - 100 * line;
        mk  = cw_marks[i];
        return 1;
      end
    end
    return 0;
  endfunction

  int line_gaps = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      raw_valid <= 0;
      raw_cw_start <= 0;
      raw_cw_off <= 0;
      lane_cw_marker <= 0;
    end else begin
      int off;
      bit mk;
      int line;
      while (line_q.size() >= 5 && sym_q.size() < 1400) build_codeword();
      if (!line_on && sym_q.size() >= 1200) line_on = 1;
      if (line_on && sym_q.size() >= 200) begin
        line = stream_pos / 100;
        for (int k = 0; k < 100; k++) raw_sym[10*k+:10] <= sym_q.pop_front();
        stream_pos += 100;
        raw_valid <= 1;
        raw_line_idx <= line;
        raw_line_marker <= cw_in_line(line, off, mk) && mk;
        raw_cw_start <= cw_in_line(line, off, mk);
        raw_cw_off <= 7'(off);
        lane_cw_marker <= cw_in_line(line, off, mk) && mk;
        while (cw_starts.size() > 0 && cw_starts[0] + 544 <= stream_pos) begin
          void'(cw_starts.pop_front());
          void'(cw_marks.pop_front());
        end
      end else begin
        raw_valid <= 0;
        raw_cw_start <= 0;
        if (snoop_exact) line_gaps++;
        check(!line_on || !traffic_on || directed, "raw line kept full");
      end
    end
  end

  // Check snoop reports
  int raw_line_at[int];
  always @(posedge clk) begin
    if (rst_n && raw_valid) begin
      automatic int closed = raw_line_idx - close_lines;
      raw_line_at[raw_line_idx] = cyc;
      if (!align) armed = 0;
      else if (!armed && raw_line_marker) begin
        armed = 1;
        armed_from = raw_line_idx + 1;
      end
      line_seen[raw_line_idx] = armed && align && raw_line_idx >= armed_from;

      // Expect the injected NACKs of the lane cycle that this line closes
      if (inj_cycle_msgs.exists(closed)) begin
        automatic bit seen = 1;
        foreach (inj_cycle_lines[closed][i]) seen &= line_seen.exists(inj_cycle_lines[closed][i]) &&
            line_seen[inj_cycle_lines[closed][i]];
        if (seen) begin
          inj_due[cyc+SNOOP_LAT] = inj_cycle_msgs[closed];
          inj_cycles++;
          if (inj_cycle_msgs[closed].size() > 1) inj_multi++;
        end
        inj_cycle_msgs.delete(closed);
        inj_cycle_lines.delete(closed);
      end

      // Note the first lane cycle that closes with a clean copy the snoop can see
      for (int i = 0; i < copy_key.size(); i++) begin
        if (copy_key[i] == closed && line_seen.exists(copy_line[i]) && line_seen[copy_line[i]] &&
            !nack_first_due.exists(copy_nack[i]))
          nack_first_due[copy_nack[i]] = cyc + SNOOP_LAT;
      end
      while (copy_key.size() > 0 && copy_key[0] < closed - 8) begin
        void'(copy_key.pop_front());
        void'(copy_line.pop_front());
        void'(copy_nack.pop_front());
      end
    end

    // Take the newest of the closed lane cycle that is not the last report
    if (rst_n && inj_due.exists(cyc)) begin
      bit [47:0] best;
      if (newest_nack(inj_due[cyc], best)) begin
        check(snoop_valid && snoop_msg == best,
              $sformatf("snoop takes the newest NACK of a lane cycle, event %0d (reported %0d, event %0d)", best[23:16],
                        snoop_valid, snoop_msg[23:16]));
        if (snoop_valid && snoop_msg == best) inj_newest++;
        last_report = best;
        last_reported = 1;
      end else begin
        check(!snoop_valid, "snoop takes no repeat of its last report");
        inj_empty++;
      end
    end else if (rst_n && snoop_exact && snoop_valid) begin
      snoop_extra++;
      check(0, $sformatf("snoop reports only when a lane cycle closes, reported event %0d", snoop_msg[23:16]));
    end
    if (rst_n) inj_due.delete(cyc);
    if (rst_n && snoop_valid && pair_of.exists(snoop_msg)) begin
      if (pairs[pair_of[snoop_msg]].older == snoop_msg) pairs[pair_of[snoop_msg]].older_taken++;
      else pairs[pair_of[snoop_msg]].newer_taken++;
    end
    if (rst_n && snoop_valid && !tail_phase) begin
      automatic bit known = inj_known.exists(snoop_msg);
      snoop_reports++;
      for (int i = 0; i < nack_log.size(); i++) begin
        if (mdl_msg(snoop_msg) == nack_msg_of(i) && !nack_corrupt[i]) begin
          known = 1;
          if (!nack_reported.exists(i) && nack_first_due.exists(i)) begin
            check(cyc == nack_first_due[i],
                  $sformatf("snoop latency for NACK %0d (first clean copy due at cycle %0d, reported at %0d)", i,
                            nack_first_due[i], cyc));
          end
          nack_reported[i] = 1;
        end
      end
      check(known, "snoop reports only sent NACKs with a clean copy");
    end
  end

  bit [63:0] nack_log[$];
  always @(posedge clk) begin
    if (rst_n && msg_valid && bd_pcs_msg_ready && msg_nack) nack_log.push_back(mdl_msg(msg_taken));
  end

  function automatic bit [63:0] nack_msg_of(int i);
    return nack_log[i];
  endfunction

  // Message events and slot requests seen by the directed phases
  int ev_total = 0;
  int slot_req_cycles = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      ev_total += int'(bd_pcs_ev_msg_sent);
      if (bd_pcs_slot_req) slot_req_cycles++;
    end
  end

  // Offer one message in a directed phase and wait until it is taken
  task automatic offer(bit nack, bit urgent, bit [3:0] kind, int limit, output bit taken);
    @(negedge clk);
    dir_nack = nack;
    dir_urgent = urgent;
    dir_data = {$urandom, 12'($urandom), kind};
    dir_asked++;
    taken = 0;
    for (int i = 0; i < limit && !taken; i++) begin
      @(negedge clk);
      taken = dir_done == dir_asked;
    end
  endtask

  task automatic wait_sent(int limit, string what);
    int i = 0;
    while (i < limit && (exp_msgs.size() > 0 || exp_nacks.size() > 0 || nack_copies != 0)) begin
      @(posedge clk);
      i++;
    end
    check(exp_msgs.size() == 0 && exp_nacks.size() == 0 && nack_copies == 0, what);
  endtask

  // Link drop with a full queue and a NACK waiting for beats
  task automatic phase_link_drop();
    bit taken;
    int sent_before;
    int nack_before;
    int slots_before;
    int flushed_before;
    int flushed_nacks_before;
    $display("cycle %0d: link drop with three queued messages and a NACK", cyc);
    directed = 1;
    wait_sent(3000, "queue empty before the link drop");
    reqs_hold = 1;
    repeat (40) @(posedge clk);
    sent_before = msgs_sent;
    nack_before = nack_words_out;
    flushed_before = flushed_msgs;
    flushed_nacks_before = flushed_nacks;
    offer(0, 1, 4'h4, 10, taken);
    check(taken, "INIT_ACK taken before the drop");
    offer(0, 0, 4'h1, 10, taken);
    check(taken, "ACK_CREDIT taken before the drop");
    offer(0, 1, 4'h3, 10, taken);
    check(taken, "INIT taken before the drop");
    offer(1, 1, 4'h2, 10, taken);
    check(taken, "NACK taken before the drop");
    @(negedge clk);
    fault_force = 1;
    fault_local_value = 1;
    repeat (5) @(negedge clk);
    offer(0, 0, 4'h1, 30, taken);
    check(!taken, "ACK_CREDIT refused while the link is down");
    fault_local_value = 0;
    repeat (2) @(negedge clk);
    fault_force = 0;
    slots_before = slot_beats;
    reqs_hold = 0;
    repeat (800) @(posedge clk);
    $display("cycle %0d: after the link returned %0d messages and %0d NACK words were sent, %0d messages and %0d NACKs were dropped",
             cyc, msgs_sent - sent_before, nack_words_out - nack_before, flushed_msgs - flushed_before,
             flushed_nacks - flushed_nacks_before);
    check(dir_done == dir_asked, "ACK_CREDIT offered during the drop taken once the link returned");
    check(msgs_sent - sent_before == 1, "only the message taken after the link returned is sent");
    check(nack_words_out == nack_before, "no NACK copy of the old session sent");
    check(slot_beats == slots_before, "no slot beat requested for the dropped messages");
    check(flushed_msgs - flushed_before == 3 && flushed_nacks - flushed_nacks_before == 1,
          "three queued messages and one NACK dropped at the link drop");
  endtask

  // A resent NACK waits while slot debt is owed and gives way to the next NACK
  task automatic phase_resend();
    bit taken;
    int words_before;
    int slots_before;
    $display("cycle %0d: resent NACKs while slot debt is owed", cyc);
    wait_sent(3000, "nothing queued before the resend phase");
    @(negedge clk);
    owed_force = 1;
    owed_value = 1;
    repeat (5) @(negedge clk);
    words_before = nack_words_out;
    slots_before = slot_beats;
    offer(1, 0, 4'h2, 10, taken);
    check(taken, "resent NACK taken while slot debt is owed");
    repeat (300) @(posedge clk);
    check(nack_words_out == words_before && slot_beats == slots_before,
          "resent NACK sends no copy and asks for no slot while slot debt is owed");
    dir_replaces = 1;
    offer(1, 0, 4'h2, 10, taken);
    check(taken, "second resend replaces the waiting one");
    repeat (100) @(posedge clk);
    check(nack_words_out == words_before, "second resend also waits");
    offer(1, 1, 4'h2, 10, taken);
    check(taken, "NACK of a new loss event replaces the waiting resend");
    dir_replaces = 0;
    wait_sent(400, "NACK of a new loss event sent at once in 32 copies");
    check(nack_words_out - words_before == 32 && slot_beats > slots_before,
          "only the new NACK was sent, with slot beats, although slot debt is owed");
    check(nacks_replaced == 2, "two waiting resends replaced");
    words_before = nack_words_out;
    offer(1, 0, 4'h2, 10, taken);
    repeat (200) @(posedge clk);
    check(nack_words_out == words_before, "third resend waits");
    @(negedge clk);
    owed_value = 0;
    wait_sent(400, "resend sent once the slot debt is paid");
    check(nack_words_out - words_before == 32, "resend sent in 32 copies after the debt fell");
    owed_force = 0;
  endtask

  // A frame open on the line when local or remote fault starts. Its rest never leaves, it counts once as cut, and
  // the next frame leaves whole.
  task automatic phase_fault_cut(bit remote);
    string kind = remote ? "remote" : "local";
    int pulses_before;
    int expected_before;
    int words_before;
    int whole_before;
    int whole_after_fault;
    bit found = 0;
    $display("cycle %0d: %s fault with a frame open on the line", cyc, kind);
    long_frames = 1;
    repeat (200) @(negedge clk);

    // Start the fault right after a START has left, so the long frame behind it is still open
    for (int i = 0; i < 3000 && !found; i++) begin
      @(negedge clk);
      found = line_frame && cyc - line_start_at <= 1;
    end
    check(found, $sformatf("%s fault: a frame starts on the line", kind));
    pulses_before = cut_pulses;
    expected_before = cuts_expected;
    words_before = cut_words;
    whole_before = frames_whole;
    if (remote) begin
      remote_force = 1;
      fault_remote_value = 1;
    end else begin
      fault_force = 1;
      fault_local_value = 1;
    end
    repeat (40) @(negedge clk);
    fault_local_value = 0;
    fault_remote_value = 0;
    repeat (2) @(negedge clk);
    fault_force = 0;
    remote_force = 0;
    whole_after_fault = frames_whole;
    repeat (400) @(negedge clk);
    $display("cycle %0d: %s fault cut %0d frame, %0d cut events, %0d words of it held back, %0d frames whole after it",
             cyc, kind, cuts_expected - expected_before, cut_pulses - pulses_before, cut_words - words_before,
             frames_whole - whole_after_fault);
    check(cuts_expected - expected_before == 1, $sformatf("%s fault: one frame open on the line as it starts", kind));
    check(cut_pulses - pulses_before == 1, $sformatf("%s fault: the cut frame counted once", kind));
    check(cut_words - words_before > 0, $sformatf("%s fault: the rest of the cut frame replaced by IDLE", kind));
    check(frames_whole - whole_after_fault > 0 && whole_after_fault == whole_before,
          $sformatf("%s fault: the frames after the cut one leave whole", kind));
    long_frames = 0;
    repeat (200) @(negedge clk);
  endtask

  // One directed cut. The MAC stream is rebuilt at a beat edge so that a frame starts at word `at` of a beat and
  // the fault starts `later` beats after that one. With `closed` set, the frame ends in word 15 of the last beat
  // before the fault instead.
  task automatic cut_case(bit remote, int at, int later, bit closed);
    string name;
    word_t words[$];
    int keep = 0;
    int data_words;
    int beats;
    int sent_data;
    int pulses_before = cut_pulses;
    int errors_before = cut_errors;
    int words_before = cut_words;
    int left_before = view_left_open;
    int inside_before = view_start_inside;
    int outside_before = view_outside;
    int whole_before;
    int whole_after_fault;
    int rest;
    bit [47:0] st;
    bit [55:0] tail;
    int failed_before = failed;
    name = remote ? "remote fault" : "local fault";
    if (later == 0) name = $sformatf("%s, START in word %0d of the beat before it", name, at);
    else name = $sformatf("%s, START in word %0d, %0d beats before it", name, at, later + 1);
    if (closed) name = {name, ", frame closed"};

    // Stop at a beat edge with the pipeline empty
    reqs_hold = 1;
    repeat (30) @(negedge clk);

    // Keep the rest of a frame that is open or cut on the line, then pad to the beat edge and to word `at`
    if (mac_open || mac_cut) begin
      while (keep < stream.size() && !(stream[keep].c && closes_frame(1, stream[keep].w))) keep++;
      keep++;
    end
    for (int i = 0; i < keep; i++) words.push_back(stream[i]);
    while (words.size() % 16 != 0) words.push_back(mk_ctrl(64'h1));
    for (int i = 0; i < at; i++) words.push_back(mk_ctrl(64'h1));
    beats = words.size() / 16 + 1 + later;

    // The frame under test: with `closed` its TERM is the last word before the fault
    data_words = closed ? 16 * (later + 1) - at - 2 : 150;
    st = {23'd0, 8'($urandom_range(0, 255)), 2'd0, 3'($urandom), 12'($urandom)};
    words.push_back(mk_ctrl({mdl_check(st), st, 8'h02}));
    for (int i = 0; i < data_words; i++) begin
      word_t d;
      d.w = {$urandom, $urandom};
      d.c = 0;
      words.push_back(d);
    end
    tail = {$urandom, $urandom};
    for (int k = 4; k < 7; k++) tail[8*k+:8] = 0;
    words.push_back(mk_ctrl({tail, 4'h0, 4'hC}));

    // A short frame behind it, which must leave whole
    for (int i = 0; i < 3; i++) words.push_back(mk_ctrl(64'h1));
    words.push_back(mk_ctrl({mdl_check(48'h5), 48'h5, 8'h02}));
    for (int i = 0; i < 8; i++) begin
      word_t d;
      d.w = {$urandom, $urandom};
      d.c = 0;
      words.push_back(d);
    end
    words.push_back(mk_ctrl(64'h8));
    for (int i = 0; i < 3; i++) words.push_back(mk_ctrl(64'h1));
    stream = words;

    // Send the beats up to the fault, then let the fault take the next requests
    req_budget = beats;
    reqs_hold = 0;
    while (req_budget != 0) @(negedge clk);
    repeat (30) @(negedge clk);
    whole_before = frames_whole;
    if (remote) begin
      remote_force = 1;
      fault_remote_value = 1;
    end else begin
      fault_force = 1;
      fault_local_value = 1;
    end
    @(negedge clk);
    req_budget = -1;
    repeat (40) @(negedge clk);
    fault_local_value = 0;
    fault_remote_value = 0;
    repeat (2) @(negedge clk);
    fault_force = 0;
    remote_force = 0;
    whole_after_fault = frames_whole;
    repeat (300) @(negedge clk);

    // Data words of the frame that left ahead of the fault, and the words of it held back after
    sent_data = 15 - at + 16 * later;
    rest = closed ? 0 : data_words - sent_data + 1;
    $display("cycle %0d: %s: %0d cut events, %0d ERROR words, %0d words held back (%0d expected), %0d frames whole after",
             cyc, name, cut_pulses - pulses_before, cut_errors - errors_before, cut_words - words_before, rest,
             frames_whole - whole_after_fault);
    check(cut_pulses - pulses_before == (closed ? 0 : 1), $sformatf("%s: cut counted %0d times", name,
                                                                   cut_pulses - pulses_before));
    check(cut_errors - errors_before == (closed ? 0 : 1),
          $sformatf("%s: %0d ERROR words in the first beat of the cut", name, cut_errors - errors_before));
    check(cut_words - words_before == rest, $sformatf("%s: %0d words of the frame held back, expected %0d", name,
                                                      cut_words - words_before, rest));
    check(view_left_open == left_before && view_start_inside == inside_before && view_outside == outside_before,
          $sformatf("%s: the receiver holds no frame open through the fault (%0d beats open, %0d STARTs inside)", name,
                    view_left_open - left_before, view_start_inside - inside_before));
    check(whole_after_fault == whole_before && frames_whole - whole_after_fault > 0,
          $sformatf("%s: the frame behind it leaves whole", name));
    $display("cycle %0d: %s: %0d checks failed", cyc, name, failed - failed_before);
  endtask

  // Cuts by IDLE and FAULT words at several beat phases
  task automatic phase_cut_phases();
    $display("cycle %0d: directed cuts at several beat phases", cyc);
    wait_sent(3000, "nothing queued before the cut phases");
    for (int remote = 1; remote >= 0; remote--) begin
      cut_case(remote, 0, 0, 0);
      cut_case(remote, 12, 0, 0);
      cut_case(remote, 15, 0, 0);
      cut_case(remote, 5, 2, 0);
      cut_case(remote, 9, 1, 1);
    end
  endtask

  task automatic offer_nack(bit urgent, int limit, string what);
    bit taken;
    offer(1, urgent, 4'h2, limit, taken);
    check(taken, what);
  endtask

  task automatic phase_nack_notice();
    int rises_before;
    int noticed_before;
    int sent_before;
    int words_before;
    int notices_before;
    int cycles_before;
    $display("cycle %0d: slot notice ahead of NACKs", cyc);
    wait_sent(3000, "nothing queued before the notice phase");
    repeat (20) @(negedge clk);
    rises_before = slot_rises;
    noticed_before = slot_rises_noticed;
    sent_before = nacks_sent;
    notices_before = notices;
    words_before = nack_words_out;

    // Two NACKs of new loss events back to back, the second taken while the first has its notice
    offer_nack(1, 10, "first NACK taken");
    offer_nack(1, 80, "second NACK taken after the first starts");
    wait_sent(400, "both NACKs sent");
    check(nacks_sent - sent_before == 2 && nack_words_out - words_before == 64, "both NACKs sent in 32 copies");

    // A resend waits for the slot debt without notice
    @(negedge clk);
    owed_force = 1;
    owed_value = 1;
    repeat (5) @(negedge clk);
    cycles_before = notice_cycles;
    words_before = nack_words_out;
    offer_nack(0, 10, "resend taken while slot debt is owed");
    repeat (300) @(posedge clk);
    check(notice_cycles == cycles_before && nack_words_out == words_before,
          "no notice and no copy while a resend waits for the slot debt");
    @(negedge clk);
    owed_value = 0;
    wait_sent(400, "resend sent once the slot debt is paid");
    check(nack_words_out - words_before == 32, "resend sent in 32 copies after its notice");

    // A new NACK taken during the notice of a resend takes its place
    repeat (20) @(negedge clk);
    words_before = nack_words_out;
    sent_before = nacks_sent;
    dir_replaces = 1;
    offer_nack(0, 10, "resend taken");
    offer_nack(1, 10, "new NACK taken during the notice of the resend");
    dir_replaces = 0;
    owed_force = 0;
    wait_sent(400, "the new NACK sent");
    check(nacks_sent - sent_before == 1 && nack_words_out - words_before == 32,
          "only the newer NACK sent, in 32 copies");
    repeat (20) @(negedge clk);
    $display("cycle %0d: %0d notices, %0d of %0d slot request rises after a full notice", cyc,
             notices - notices_before, slot_rises_noticed - noticed_before, slot_rises - rises_before);
    check(notices - notices_before == 4, "one notice for each NACK sent");
    check(slot_rises - rises_before > 0 && slot_rises_noticed - noticed_before == slot_rises - rises_before,
          "every slot request of the phase follows a full notice");
  endtask

  // Remote fault words in bypass codewords whose verdict is bad, then good
  task automatic phase_bypass_fault();
    int rises_before;
    int injected_before;
    $display("cycle %0d: remote fault words in bypass codewords with a bad verdict", cyc);
    @(negedge clk);
    dir_rx = 1;
    force_byp = 1;
    byp_bad_pct = 100;
    repeat (30) @(negedge clk);
    rises_before = remote_rises;
    injected_before = fault_injected;
    inject_fault = 1;
    repeat (400) @(negedge clk);
    inject_fault = 0;
    repeat (30) @(negedge clk);
    $display("cycle %0d: %0d fault words in bad bypass codewords, remote fault raised %0d times", cyc,
             fault_injected - injected_before, remote_rises - rises_before);
    check(fault_injected - injected_before > 20, "fault words placed in bad bypass codewords");
    check(remote_rises == rises_before && !rx_remote_fault,
          "no remote fault from a fault word of a bad bypass codeword");
    byp_bad_pct = 0;
    repeat (30) @(negedge clk);
    injected_before = fault_injected;
    inject_fault = 1;
    repeat (40) @(negedge clk);
    inject_fault = 0;
    repeat (30) @(negedge clk);
    $display("cycle %0d: %0d fault words in good bypass codewords, remote fault raised %0d times", cyc,
             fault_injected - injected_before, remote_rises - rises_before);
    check(remote_rises > rises_before, "remote fault from a fault word of a good bypass codeword");
    repeat (40) @(negedge clk);
    byp_bad_pct = 30;
    force_byp = 0;
    dir_rx = 0;
  endtask

  // Bad words ahead of a valid START in the same block, and a beat of bad words only
  task automatic phase_bad_words();
    int counted_before;
    int starts_before;
    $display("cycle %0d: bad words ahead of the next START in one block", cyc);
    @(negedge clk);
    dir_rx = 1;
    force_fec = 1;
    repeat (30) @(negedge clk);
    counted_before = bad_counted;
    starts_before = starts_kept;
    inject_bad = 4;
    repeat (60) @(negedge clk);
    $display("cycle %0d: %0d STARTs delivered beside bad words, %0d bad words counted", cyc,
             starts_kept - starts_before, bad_counted - counted_before);
    check(inject_bad == 0 && starts_kept - starts_before == 12, "every START beside a bad word delivered");
    check(bad_counted - counted_before == 28, "each bad word counted, sixteen in one beat");
    force_fec = 0;
    dir_rx = 0;
  endtask

  // Wait until every injected NACK is judged, then set the lanes for the next part
  task automatic settle_lanes(int shift[8], int count[8]);
    int i = 0;
    while (i < 400 && (pair_codewords > 0 || snoop_inject > 0 || inj_cycle_msgs.size() > 0 || inj_due.size() > 0)) begin
      @(negedge clk);
      i++;
    end
    check(inj_cycle_msgs.size() == 0 && inj_due.size() == 0, "injected NACKs judged before the lanes change");
    set_lanes(shift, count);
    repeat (30) @(negedge clk);
  endtask

  // Lane cycles that hold NACKs with different loss-event numbers
  task automatic phase_snoop_newest();
    int cycles_before;
    int multi_before;
    int newest_before;
    $display("cycle %0d: NACKs with different numbers in one lane cycle", cyc);
    wait_sent(3000, "nothing queued before the snoop phase");
    @(negedge clk);
    dir_rx = 1;
    snoop_exact = 1;
    cycles_before = inj_cycles;
    multi_before = inj_multi;
    newest_before = inj_newest;
    snoop_inject = 16;
    repeat (300) @(negedge clk);
    $display("cycle %0d: %0d lane cycles with injected NACKs, %0d with several, newest taken in %0d", cyc,
             inj_cycles - cycles_before, inj_multi - multi_before, inj_newest - newest_before);
    check(snoop_inject == 0 && inj_multi - multi_before > 10, "lane cycles with several NACKs exercised");
    check(inj_newest - newest_before == inj_cycles - cycles_before, "the newest NACK of every lane cycle taken");
    snoop_exact = 0;
    dir_rx = 0;
  endtask

  // Judge the pairs placed since a given one
  task automatic judge_pairs(int first, string what);
    int one_cycle = 0;
    int one_cycle_ok = 0;
    int two_cycles = 0;
    int two_cycles_ok = 0;
    int split_lines = 0;
    int split_cycles = 0;
    for (int i = first; i < pairs.size(); i++) begin
      if (pairs[i].one_cycle) begin
        one_cycle++;
        if (!pairs[i].one_line) split_lines++;
        if (pairs[i].newer_taken == 1 && pairs[i].older_taken == 0) one_cycle_ok++;
      end else begin
        two_cycles++;
        if (pairs[i].one_line) split_cycles++;
        if (pairs[i].newer_taken == 1 && pairs[i].older_taken == 1) two_cycles_ok++;
      end
    end
    $display("cycle %0d: %s: %0d pairs in one lane cycle (%0d of them in two raw lines), newer alone taken in %0d; %0d in two lane cycles (%0d of them in one raw line), both taken in %0d",
             cyc, what, one_cycle, split_lines, one_cycle_ok, two_cycles, split_cycles, two_cycles_ok);
    check(one_cycle_ok == one_cycle, $sformatf("%s: only the newer NACK taken from pairs in one lane cycle", what));
    check(two_cycles_ok == two_cycles, $sformatf("%s: both NACKs taken from pairs in two lane cycles", what));
  endtask

  // NACK pairs that end in one line, the first word carried over from the line before
  task automatic phase_snoop_straddle(int shift[8], int count[8], string what);
    int first;
    $display("cycle %0d: NACK pairs ending in one line, the first begun in the line before, %s", cyc, what);
    wait_sent(3000, "nothing queued before the straddle phase");
    @(negedge clk);
    dir_rx = 1;
    settle_lanes(shift, count);
    snoop_exact = 1;
    first = pairs.size();
    pair_by_cycle = 0;
    pair_case = '{0, 0};
    pair_codewords = 60;
    while (pair_codewords > 0) @(negedge clk);
    repeat (100) @(negedge clk);
    check(pairs.size() - first > 40, $sformatf("straddle, %s: pairs placed", what));
    check(pair_case[0] > 0 && pair_case[1] > 0, $sformatf("straddle, %s: beat 3 pair placed in both orders", what));
    judge_pairs(first, $sformatf("straddle, %s", what));
    snoop_exact = 0;
    dir_rx = 0;
  endtask

  // NACK pairs that end in one lane cycle and two raw lines, or in two lane cycles and one raw line
  task automatic phase_snoop_cycles(int shift[8], int count[8], string what, int one_cycle_min, int two_cycles_min,
                                   bit beat3);
    int first;
    int kind_before[4] = pair_kind;
    $display("cycle %0d: NACK pairs split between lane cycles and raw lines, %s", cyc, what);
    wait_sent(3000, "nothing queued before the lane cycle phase");
    @(negedge clk);
    dir_rx = 1;
    settle_lanes(shift, count);
    snoop_exact = 1;
    first = pairs.size();
    pair_by_cycle = 1;
    pair_case = '{0, 0};
    pair_codewords = 50;
    while (pair_codewords > 0) @(negedge clk);
    repeat (100) @(negedge clk);
    pair_by_cycle = 0;
    $display("cycle %0d: lane cycles, %s: beat 3 pair in one lane cycle and two raw lines %0d and %0d times", cyc, what,
             pair_case[0], pair_case[1]);
    check(pair_kind[2] - kind_before[2] >= one_cycle_min,
          $sformatf("lane cycles, %s: pairs in one lane cycle and two raw lines", what));
    check(pair_kind[1] - kind_before[1] >= two_cycles_min,
          $sformatf("lane cycles, %s: pairs in two lane cycles and one raw line", what));
    if (beat3)
      check(pair_case[0] > 0 && pair_case[1] > 0, $sformatf("lane cycles, %s: beat 3 pair placed in both orders", what));
    judge_pairs(first, $sformatf("lane cycles, %s", what));
    snoop_exact = 0;
    dir_rx = 0;
  endtask

  // Run the snoop phases at several lane shifts and counts
  task automatic phase_snoop_lanes();
    int shift[8];
    int count[8];
    int own_shift[8] = lane_shift;
    int own_count[8] = lane_count;
    phase_snoop_newest();
    phase_snoop_straddle(own_shift, own_count, "shifts 40 and 45");
    for (int lane = 0; lane < 8; lane++) begin
      shift[lane] = 125;
      count[lane] = 1;
    end
    phase_snoop_straddle(shift, count, "shift 125");
    phase_snoop_cycles(shift, count, "shift 125", 10, 0, 0);
    for (int lane = 0; lane < 8; lane++) shift[lane] = 60;
    phase_snoop_cycles(shift, count, "shift 60", 10, 10, 1);
    for (int lane = 0; lane < 8; lane++) shift[lane] = lane < 4 ? 3 : 8;
    phase_snoop_cycles(shift, count, "shifts 3 and 8", 3, 10, 0);
    for (int lane = 0; lane < 8; lane++) begin
      shift[lane] = $urandom_range(1, 125);
      count[lane] = $urandom_range(0, 2);
    end
    begin
      automatic string lanes = "";
      for (int lane = 0; lane < 8; lane++) lanes = {lanes, $sformatf(" %0d/%0d", shift[lane], count[lane])};
      $display("cycle %0d: random lane shifts and counts:%s", cyc, lanes);
    end
    phase_snoop_cycles(shift, count, "random shifts and counts", 5, 5, 0);
    settle_lanes(own_shift, own_count);
    $display("cycle %0d: %0d snoop reports outside a closing lane cycle, %0d raw line gaps", cyc, snoop_extra, line_gaps);
    check(line_gaps == 0, "raw line kept full in the snoop phases");
  endtask

  // Core reset with queued messages
  task automatic phase_core_reset();
    bit taken;
    int events_before;
    int slots_before;
    $display("cycle %0d: core reset with three queued messages and a NACK", cyc);
    wait_sent(3000, "nothing queued before the reset phase");
    reqs_hold = 1;
    repeat (40) @(posedge clk);
    tail_phase = 1;
    offer(0, 0, 4'h4, 10, taken);
    offer(0, 0, 4'h1, 10, taken);
    offer(0, 0, 4'h3, 10, taken);
    offer(1, 1, 4'h2, 10, taken);
    check(taken, "messages taken before the reset");
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    events_before = ev_total;
    slots_before = slot_req_cycles;
    reqs_hold = 0;
    repeat (600) @(posedge clk);
    check(ev_total == events_before && slot_req_cycles == slots_before,
          "no message and no slot request after a core reset");
    offer(0, 0, 4'h1, 10, taken);
    check(taken, "message taken after the reset");
    repeat (400) @(posedge clk);
    $display("cycle %0d: %0d messages placed after the reset, %0d of them offered after it", cyc,
             ev_total - events_before, 1);
    check(ev_total - events_before == 1, "a message offered after the reset is placed");
  endtask

  // Watchdog
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cyc);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  initial begin
    if ($test$plusargs("trace")) $dumpfile("tb_pcs.vcd");
    rst_n = 0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1;
    $display("reset released, traffic starts");
    traffic_on = 1;
    offers_on = 1;
    for (int i = 1; i <= 4; i++) begin
      repeat (RUN_CYCLES / 4) @(posedge clk);
      $display("cycle %0d: %0d beats sent, %0d received, %0d messages, %0d NACKs, %0d frames",
               cyc, beats_out, rx_beats, msgs_sent, nacks_sent, frames_made);
    end
    offers_on = 0;
    phase_link_drop();
    phase_resend();
    phase_fault_cut(0);
    phase_fault_cut(1);
    phase_cut_phases();
    phase_nack_notice();
    phase_bypass_fault();
    phase_bad_words();
    phase_snoop_lanes();
    traffic_on = 0;
    repeat (DRAIN_CYCLES) @(posedge clk);

    // Final tallies
    check(exp_msgs.size() == 0, $sformatf("all messages sent (%0d left)", exp_msgs.size()));
    check(exp_nacks.size() == 0 && nack_copies == 0, "every NACK sent in 32 copies");
    check(slot_beats >= 8 * nacks_sent, "slot requested for every NACK");
    $display("NACK copies: %0d NACKs sent whole, %0d copies out of line", nacks_sent, nack_gaps);
    check(msgs_sent > 20 && nacks_sent > 5, "enough messages exercised");
    check(wait_checks > 20, "waiting messages flagged");
    $display("%0d beats carried two or three queued messages", pair_beats);
    check(pair_beats > 0, "several queued messages placed in one beat");
    $display("live ACK: %0d ACK_CREDIT words left with a newer E, %0d NACK copies and %0d INIT or INIT_ACK words kept theirs",
             acks_live, nacks_kept, others_kept);
    check(acks_live > 10, "queued ACK_CREDIT words refreshed with a newer E");
    check(nacks_kept > 10 && others_kept > 5, "NACK, INIT and INIT_ACK words kept while E moved");
    check(corrupted > 20, "corrupted beats exercised");
    $display("bypass: %0d codewords, %0d with a bad verdict", byp_cws, byp_cws_bad);
    check(byp_cws > 100 && byp_cws_bad > 20, "bypass codewords with good and bad verdicts exercised");
    check(fault_beats > 0 && remote_seen > 0, "remote fault received and flagged");
    foreach (nack_first_due[i]) begin
      check(nack_reported.exists(i), $sformatf("clean NACK %0d snooped", i));
    end
    for (int i = 0; i < nack_corrupt.size(); i++) if (nack_corrupt[i]) nack_bad_total++;
    check(nack_bad_total > 0, "corrupted NACKs exercised");
    check(marker_nacks > 10, "plain NACK blocks in the marker area exercised");
    $display("snoop: %0d reports, %0d clean NACKs, %0d fully corrupted NACKs ignored",
             snoop_reports, nack_first_due.size(), nack_bad_total);
    $display("link drops: %0d messages and %0d NACKs dropped, %0d cycles with an offer refused", flushed_msgs,
             flushed_nacks, down_offers);
    check(flushed_msgs >= 3 && down_offers > 0, "link drops emptied the queue and refused offers");
    check(block_checks > 1000, "one message a block checked");
    $display("idle flag: %0d beats of IDLE words alone", idle_beats);
    check(idle_beats > 100, "beats of IDLE words alone flagged");
    $display("cut frames: %0d frames open at a fault, %0d cut events, %0d words held back, %0d NACK notices", cuts_expected,
             cut_pulses, cut_words, notices);
    check(cut_pulses == cuts_expected && cuts_expected >= 2, "every frame cut by fault words counted once");
    check(cut_errors == cuts_expected, $sformatf("every cut frame ended by one ERROR word (%0d of %0d)", cut_errors,
                                                 cuts_expected));
    $display("receiver view: %0d beats of fault or IDLE words with a frame open, %0d STARTs inside a frame, %0d data words outside",
             view_left_open, view_start_inside, view_outside);
    check(view_start_inside == 0 && view_outside == 0, "every frame ends at the receiver before the next START");
    traffic_on = 1;
    phase_core_reset();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
