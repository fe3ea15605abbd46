// Retry mode change testbench

`timescale 1ps / 1ps

module tb_llr_mode;

  localparam int PERIOD = 2353;
  localparam int ROUNDS = 16;
  localparam int DOWN_LEN = 200;
  localparam int INIT_ACK_DELAY = 30;
  localparam int ACK_EVERY = 40;
  localparam int FIRE_DELAY = 9;

  localparam int T_IDLE = 1;
  localparam int T_START = 2;
  localparam int T_ERROR = 3;
  localparam int T_ABORT = 4;
  localparam int T_MSG = 5;
  localparam int T_SLOT = 7;
  localparam int T_TERM0 = 8;

  bit clk = 0;
  logic rst_n = 1;
  always #(PERIOD / 2) clk = ~clk;

  logic rst_seen;
  wire  rst_first = rst_n && !rst_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_seen <= 1'b0;
    else rst_seen <= 1'b1;
  end

  // Configuration and link
  logic          cfg_retry_en;
  logic          link_up;

  // Client bus at the port and the credit unit output register, credits off
  logic          tx_valid;
  logic [1023:0] tx_data;
  logic [   7:0] tx_sop;
  logic [   7:0] tx_eop;
  logic [   7:0] tx_ts_req;
  logic [ 127:0] tx_ts_tag;
  wire           tx_ready;
  logic          cbf_valid;
  logic [1023:0] cbf_data;
  logic [   7:0] cbf_sop;
  logic [   7:0] cbf_eop;
  logic [   7:0] cbf_ts_req;
  logic [ 127:0] cbf_ts_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbf_valid  <= 1'b0;
      cbf_sop    <= 8'd0;
      cbf_eop    <= 8'd0;
      cbf_ts_req <= 8'd0;
    end else if (tx_ready) begin
      cbf_valid  <= tx_valid;
      cbf_sop    <= tx_valid ? tx_sop : 8'd0;
      cbf_eop    <= tx_valid ? tx_eop : 8'd0;
      cbf_ts_req <= tx_valid ? tx_ts_req : 8'd0;
      cbf_ts_tag <= tx_ts_tag;
      cbf_data   <= tx_data;
    end
  end

  // Retry unit to MAC
  wire           llr_valid;
  wire  [1023:0] llr_data;
  wire  [   7:0] llr_sop;
  wire  [   7:0] llr_eop;
  wire  [   7:0] llr_err;
  wire  [  31:0] llr_empty;
  wire  [  23:0] llr_class;
  wire  [   7:0] llr_ts_req;
  wire  [ 127:0] llr_ts_tag;
  wire           llr_link;
  wire  [  95:0] llr_seq;
  wire  [  15:0] llr_replay;
  wire           llr_abort;
  wire           llr_purge;
  wire  [  11:0] llr_ack;
  wire           llr_ack_valid;
  wire           mtx_ready;
  wire           mtx_empty;

  // Messages
  logic [   3:0] msg_in_valid;
  logic [ 191:0] msg_in;
  wire           msg_valid;
  wire  [  47:0] msg_data;
  logic          pcs_ready;

  // Line side of the MAC
  logic          pcs_req;
  wire           beat_valid;
  wire  [1023:0] beat;
  wire  [  15:0] beat_ctrl;
  wire  [   3:0] beat_mark;
  logic [   1:0] fire;
  logic [  79:0] time_now;
  wire           txts_valid;
  wire  [  15:0] txts_tag;
  wire  [  79:0] txts_time;

  bd_llr u_llr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rst_first             (rst_first),
      .cfg_retry_en          (cfg_retry_en),
      .cfg_llr_ack_frames    (8'd8),
      .cfg_llr_ack_time      (16'd100),
      .cfg_llr_replay_timeout(20'hFFFFF),
      .cfg_llr_nack_resend   (16'd300),
      .cfg_llr_refresh       (16'd1000),
      .link_up               (link_up),
      .bd_cdc_remote_fault   (1'b0),
      .tx_valid              (tx_valid),
      .tx_ready              (tx_ready),
      .tx_sop                (tx_sop),
      .tx_eop                (tx_eop),
      .bd_cbf_tx_valid       (cbf_valid),
      .bd_cbf_tx_data        (cbf_data),
      .bd_cbf_tx_sop         (cbf_sop),
      .bd_cbf_tx_eop         (cbf_eop),
      .bd_cbf_tx_err         (8'd0),
      .bd_cbf_tx_empty       (32'd0),
      .bd_cbf_tx_class       (24'd0),
      .bd_cbf_tx_ts_req      (cbf_ts_req),
      .bd_cbf_tx_ts_tag      (cbf_ts_tag),
      .bd_llr_tx_ready       (tx_ready),
      .bd_llr_tx_valid       (llr_valid),
      .bd_llr_tx_data        (llr_data),
      .bd_llr_tx_sop         (llr_sop),
      .bd_llr_tx_eop         (llr_eop),
      .bd_llr_tx_err         (llr_err),
      .bd_llr_tx_empty       (llr_empty),
      .bd_llr_tx_class       (llr_class),
      .bd_llr_tx_ts_req      (llr_ts_req),
      .bd_llr_tx_ts_tag      (llr_ts_tag),
      .bd_llr_tx_link        (llr_link),
      .bd_llr_seq            (llr_seq),
      .bd_llr_replay         (llr_replay),
      .bd_llr_abort          (llr_abort),
      .bd_llr_purge          (llr_purge),
      .bd_mtx_tx_ready       (mtx_ready),
      .bd_mtx_tx_empty       (mtx_empty),
      .bd_mrx_rx_valid       (1'b0),
      .bd_mrx_rx_data        (1024'd0),
      .bd_mrx_rx_sop         (8'd0),
      .bd_mrx_rx_eop         (8'd0),
      .bd_mrx_rx_empty       (32'd0),
      .bd_mrx_rx_class       (24'd0),
      .bd_mrx_rx_status      (24'd0),
      .bd_mrx_rx_seq         (96'd0),
      .bd_mrx_rx_replay      (16'd0),
      .bd_mrx_ts_valid       (2'd0),
      .bd_mrx_ts_seg         (6'd0),
      .bd_mrx_ts_time        (160'd0),
      .rx_valid              (),
      .rx_data               (),
      .rx_sop                (),
      .rx_eop                (),
      .rx_empty              (),
      .rx_class              (),
      .rx_status             (),
      .rx_ts_valid           (),
      .rx_ts_seg             (),
      .rx_ts_time            (),
      .rx_ts_replay          (),
      .bd_mrx_msg_valid      (msg_in_valid),
      .bd_mrx_msg            (msg_in),
      .bd_mrx_ack_valid      (1'b0),
      .bd_mrx_ack            (12'd0),
      .bd_mrx_held_starts    (7'd0),
      .bd_cdc_nack_valid     (1'b0),
      .bd_cdc_nack_msg       (48'd0),
      .bd_cdc_uncorr         (1'b0),
      .bd_llr_msg_valid      (msg_valid),
      .bd_llr_msg_data       (msg_data),
      .bd_llr_msg_urgent     (),
      .bd_llr_msg_nack       (),
      .bd_llr_ack            (llr_ack),
      .bd_llr_ack_valid      (llr_ack_valid),
      .bd_pcs_msg_ready      (pcs_ready),
      .bd_cbf_cr_due         (1'b0),
      .bd_cbf_cr_urgent      (1'b0),
      .bd_cbf_cr_class       (3'd0),
      .bd_cbf_cr_count       (16'd0),
      .bd_cbf_cr_ahead       (1'b0),
      .bd_llr_cr_sent        (),
      .bd_llr_cr_sent_class  (),
      .bd_llr_cr_sent_count  (),
      .bd_llr_cr_sent_ahead  (),
      .bd_llr_refresh        (),
      .bd_cbf_hold_init_ack  (1'b0),
      .bd_llr_tx_session_up  (),
      .bd_llr_tx_init_done   (),
      .bd_llr_rx_init        (),
      .bd_llr_rx_reset_mark  (),
      .bd_llr_link_drop      (),
      .bd_llr_ev_nack_sent   (),
      .bd_llr_ev_nack_taken  (),
      .bd_llr_ev_replay      (),
      .bd_llr_ev_timeout     (),
      .bd_llr_ev_dup         (),
      .bd_llr_ev_future      (),
      .bd_llr_ev_init        (),
      .bd_llr_ev_link_drop   (),
      .bd_llr_alarm_timeout  ()
  );

  bd_mtx u_mtx (
      .clk                (clk),
      .rst_n              (rst_n),
      .tx_valid           (llr_valid),
      .tx_ready           (mtx_ready),
      .tx_data            (llr_data),
      .tx_sop             (llr_sop),
      .tx_eop             (llr_eop),
      .tx_err             (llr_err),
      .tx_empty           (llr_empty),
      .tx_class           (llr_class),
      .tx_ts_req          (llr_ts_req),
      .tx_ts_tag          (llr_ts_tag),
      .bd_pcs_req         (pcs_req),
      .bd_pcs_slot_req    (1'b0),
      .bd_pcs_slot_notice (1'b0),
      .bd_lane_mk_debt    (1'b0),
      .bd_pcs_msg_wait    (1'b0),
      .bd_mtx_slot_owed   (),
      .link_up            (link_up),
      .bd_cdc_remote_fault(1'b0),
      .bd_llr_seq         (llr_seq),
      .bd_llr_replay      (llr_replay),
      .bd_llr_tx_link     (llr_link),
      .bd_llr_abort       (llr_abort),
      .bd_llr_purge       (llr_purge),
      .bd_llr_ack         (llr_ack),
      .bd_llr_ack_valid   (llr_ack_valid),
      .time_now           (time_now),
      .bd_fenc_ts_fire    (fire),
      .bd_mtx_beat_valid  (beat_valid),
      .bd_mtx_beat        (beat),
      .bd_mtx_beat_ctrl   (beat_ctrl),
      .bd_mtx_beat_mark   (beat_mark),
      .bd_mtx_tx_empty    (mtx_empty),
      .txts_valid         (txts_valid),
      .txts_tag           (txts_tag),
      .txts_time          (txts_time),
      .txts_replay        (),
      .bd_mtx_ev_frames   (),
      .bd_mtx_ev_bytes    (),
      .bd_mtx_ev_bins     (),
      .bd_mtx_ev_err      (),
      .bd_mtx_ev_oversize (),
      .bd_mtx_ev_drop     (),
      .bd_mtx_ev_abort    (),
      .bd_mtx_ev_debt_paid(),
      .bd_mtx_ev_filler   (),
      .bd_mtx_ev_ts_lost  ()
  );

  // Results
  int passed = 0;
  int failed = 0;
  int fail_prints = 0;
  int cyc = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (fail_prints < 30) begin
        fail_prints++;
        $display("FAIL cycle %0d: %s", cyc, what);
      end
    end
  endfunction

  // Client frames of 4 to 40 full segments. Segment k of frame n carries n and k.
  int frame_len[int];
  bit frame_ts[int];
  bit client_on = 1;
  int cur_id = 0;
  int cur_seg = 0;
  int next_id = 1;

  function automatic void build_beat();
    int sops = 0;
    int eops = 0;
    tx_data = '0;
    tx_sop  = '0;
    tx_eop  = '0;
    tx_ts_req = '0;
    tx_ts_tag = '0;
    for (int s = 0; s < 8; s++) begin
      if (cur_id == 0) begin
        if (!client_on || sops == 2 || eops == 2) break;
        cur_id = next_id++;
        frame_len[cur_id] = $urandom_range(4, 40);
        frame_ts[cur_id] = ($urandom_range(0, 99) < 30);
        cur_seg = 0;
        tx_sop[s] = 1'b1;
        tx_ts_req[s] = frame_ts[cur_id];
        tx_ts_tag[16*s+:16] = 16'(cur_id);
        sops++;
      end
      tx_data[128*s+:128] = {64'(cur_id), 64'(cur_seg)};
      cur_seg++;
      if (cur_seg == frame_len[cur_id]) begin
        tx_eop[s] = 1'b1;
        eops++;
        cur_id = 0;
      end
    end
  endfunction

  // Frames that the retry unit takes up to the edge at which its mode register has changed
  // belong to the old mode. Those it takes later, even while the link is still down, belong
  // to the new one.
  int last_taken = 0;
  int last_old = 0;
  int taken_at[int];

  function automatic void note_taken();
    if (cbf_valid && tx_ready) begin
      for (int s = 0; s < 8; s++)
        if (cbf_sop[s]) begin
          taken_at[int'(cbf_data[128*s+64+:64])] = cyc;
          if (int'(cbf_data[128*s+64+:64]) > last_taken) last_taken = int'(cbf_data[128*s+64+:64]);
        end
    end
  endfunction

  // Line words. The PCS sends IDLE words in place of the rest of a frame that was
  // open on the line at the drop, up to and with its closing word, so the parser
  // skips those. From the first beat after each return every frame must be whole,
  // a frame of the new mode and taken after the change.
  bit checking = 0;
  bit gap_seen = 0;
  bit line_open = 0;
  bit cut_rest = 0;
  logic [63:0] words[$];
  int last_line_id = 0;
  int n_checked = 0;
  int n_old = 0;
  int n_parts = 0;
  int n_cut_skipped = 0;

  int start_cycle = 0;
  int stamp_due[int];

  function automatic void frame_done(int kind);
    int id;
    int n;
    bit ok;
    if (words.size() >= 2 && kind == T_TERM0 + 4) begin
      id = int'(words[1]);
      if (frame_ts.exists(id) && frame_ts[id]) stamp_due[id] = start_cycle;
    end
    if (!checking) return;
    if (kind != T_TERM0 + 4) n_parts++;
    check(kind == T_TERM0 + 4, $sformatf("frame after the return ended by word type %0d", kind));
    if (words.size() < 2) begin
      check(0, $sformatf("frame after the return with %0d data words", words.size()));
      return;
    end
    id = int'(words[1]);
    if (!frame_len.exists(id)) begin
      check(0, $sformatf("frame after the return carries unknown frame number %0d", id));
      return;
    end
    n = frame_len[id];
    if (id <= last_old) n_old++;
    check(id > last_old, $sformatf("frame %0d of the old mode, taken in cycle %0d, reached the line after the return",
                                   id, taken_at[id]));
    check(id > last_line_id, $sformatf("frame %0d on the line after frame %0d", id, last_line_id));
    last_line_id = id;
    ok = (words.size() == 2 * n);
    for (int k = 0; k < n && ok; k++) ok = (words[2*k] == 64'(k)) && (words[2*k+1] == 64'(id));
    check(ok, $sformatf("frame %0d is not whole on the line (%0d data words, %0d segments)", id, words.size(), n));
    n_checked++;
  endfunction

  always @(posedge clk) begin
    logic [63:0] w;
    int t;
    if (rst_n && beat_valid) begin
      if (gap_seen) begin
        cut_rest = line_open;
        line_open = 0;
        gap_seen = 0;
      end
      for (int i = 0; i < 16; i++) begin
        w = beat[64*i+:64];
        t = int'(w[3:0]);
        if (!beat_ctrl[i]) begin
          if (cut_rest) begin
            n_cut_skipped++;
            continue;
          end
          if (line_open) words.push_back(w);
          else if (checking) check(0, "data word outside a frame after the return");
        end else if (t == T_START) begin
          cut_rest = 0;
          if (line_open && checking) check(0, "START inside an open frame after the return");
          if (checking) begin
            check(w[37] == 1'b0, "START after the return carries a valid ACK");
            check(w[24:23] == 2'd0, "START after the return carries a replay count");
          end
          line_open = 1;
          start_cycle = cyc;
          words.delete();
        end else if (t >= T_TERM0 || t == T_ERROR || t == T_ABORT) begin
          if (cut_rest) begin
            cut_rest = 0;
            n_cut_skipped++;
            continue;
          end
          if (line_open) frame_done(t);
          else if (checking) check(0, $sformatf("closing word type %0d outside a frame after the return", t));
          if (!line_open && checking && t == T_ABORT) n_parts++;
          line_open = 0;
        end else if (t != T_IDLE && t != T_SLOT && t != T_MSG) begin
          if (checking) check(0, $sformatf("word type %0d after the return", t));
        end
      end
    end
  end

  // Encoder fires for the marked blocks, and the stamps reported. Stamps come in the order of
  // the frames, and the stamp of a frame seen whole on the line lies a fixed distance after the
  // beat of its START. A stamp of a discarded frame only has to keep that order.
  logic [3:0] mark_hist[FIRE_DELAY];
  int last_tag = 0;
  int stamp_offset = -1;
  int n_stamps_line = 0;
  int n_stamps_other = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < FIRE_DELAY; k++) mark_hist[k] <= 4'd0;
      fire <= 2'd0;
    end else begin
      mark_hist[0] <= beat_valid ? beat_mark : 4'd0;
      for (int k = 1; k < FIRE_DELAY; k++) mark_hist[k] <= mark_hist[k-1];
      fire <= 2'(mark_hist[FIRE_DELAY-1][0] + mark_hist[FIRE_DELAY-1][1] + mark_hist[FIRE_DELAY-1][2] +
                 mark_hist[FIRE_DELAY-1][3]);
    end
  end

  always @(posedge clk) begin
    int tag;
    int at;
    if (rst_n && txts_valid) begin
      tag = int'(txts_tag);
      at  = int'(txts_time[31:0]);
      check(tag > last_tag, $sformatf("stamp of frame %0d after the stamp of frame %0d", tag, last_tag));
      last_tag = tag;
      if (stamp_due.exists(tag)) begin
        if (stamp_offset < 0) stamp_offset = at - stamp_due[tag];
        check(at - stamp_due[tag] == stamp_offset, $sformatf(
              "stamp of frame %0d is %0d cycles after its START beat, others %0d", tag, at - stamp_due[tag],
              stamp_offset));
        stamp_due.delete(tag);
        n_stamps_line++;
      end else n_stamps_other++;
    end
  end

  // Partner: INIT_ACK for every INIT, and ACKs for the frames handed to the MAC
  int init_ack_at = -1;
  int init_epoch = 0;
  int n_inits = 0;
  int n_sessions = 0;
  int seq_out = -1;

  always @(posedge clk) begin
    if (rst_n && msg_valid && pcs_ready && msg_data[3:0] == 4'd3) begin
      init_epoch  = int'(msg_data[11:4]);
      init_ack_at = cyc + INIT_ACK_DELAY;
      n_inits++;
    end
    if (rst_n && llr_valid && mtx_ready) begin
      for (int s = 0; s < 8; s++) if (llr_sop[s]) seq_out = int'(llr_seq[12*s+:12]);
    end
  end

  // Link, requests and stimulus, driven between clock edges
  bit pcs_stall = 0;
  bit taken = 0;
  bit return_due = 0;
  bit turn_due = 0;
  int turn_edges = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      cyc++;
      time_now = 80'(cyc);

      // Record what the next edge takes, under the link state it was judged by
      note_taken();
      if (turn_edges > 0) begin
        turn_edges--;
        if (turn_edges == 0) last_old = last_taken;
      end
      if (turn_due) begin
        $display("progress cycle %0d: CTRL.RETRY_EN %0s with the link down", cyc, cfg_retry_en ? "cleared" : "set");
        cfg_retry_en = !cfg_retry_en;
        turn_edges = 1;
        turn_due = 0;
      end
      if (return_due) begin
        last_line_id = last_old;
        link_up = 1;
        gap_seen = 1;
        checking = 1;
        return_due = 0;
        $display("progress cycle %0d: link back with retry %0s, frames up to %0d of the old mode", cyc,
                 cfg_retry_en ? "on" : "off", last_old);
      end
      pcs_req = link_up && !pcs_stall && ($urandom_range(0, 99) < 95);
      pcs_ready = link_up;
      msg_in_valid = '0;
      msg_in = '0;
      if (init_ack_at == cyc && link_up) begin
        msg_in_valid[0] = 1'b1;
        msg_in[3:0] = 4'd4;
        msg_in[11:4] = 8'(init_epoch);
        n_sessions++;
      end else if (cfg_retry_en && link_up && seq_out >= 0 && cyc % ACK_EVERY == 0) begin
        msg_in_valid[0] = 1'b1;
        msg_in[3:0] = 4'd1;
        msg_in[15:4] = 12'((seq_out + 1) & 12'hFFF);
      end
      if (taken || !tx_valid) begin
        tx_valid = (client_on || cur_id != 0) && ($urandom_range(0, 99) < 95);
        if (tx_valid) build_beat();
      end
      taken = tx_valid && tx_ready;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  int turn_at;

  initial begin
    tx_valid = 0;
    tx_data = '0;
    tx_sop = '0;
    tx_eop = '0;
    tx_ts_req = '0;
    tx_ts_tag = '0;
    time_now = '0;
    pcs_req = 0;
    pcs_ready = 0;
    msg_in_valid = '0;
    msg_in = '0;
    cfg_retry_en = 1;
    link_up = 1;
    #1 rst_n = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1;
    $display("llr mode: %0d link drops, each with CTRL.RETRY_EN changed while the link is down", ROUNDS);
    wait_cycles(600);
    for (int r = 0; r < ROUNDS; r++) begin
      wait_cycles($urandom_range(300, 800));

      // Let the MAC buffer fill ahead of some of the drops
      if (r % 2 == 1) begin
        pcs_stall = 1;
        wait_cycles($urandom_range(5, 40));
      end
      checking = 0;
      @(negedge clk);
      link_up = 0;
      pcs_stall = 0;
      seq_out = -1;
      turn_at = $urandom_range(1, 60);
      wait_cycles(turn_at);
      turn_due = 1;
      wait (!turn_due);
      wait_cycles(DOWN_LEN - turn_at);
      return_due = 1;
      wait (!return_due);
    end
    wait_cycles(800);
    client_on = 0;
    wait_cycles(400);
    $display("llr mode: %0d frames checked after the returns, %0d words of cut frames skipped, %0d INITs, %0d sessions",
             n_checked, n_cut_skipped, n_inits, n_sessions);
    $display("MEASURED llr mode_change: %0d frames of the old mode and %0d frames in part after a return",
             n_old, n_parts);
    check(n_checked > ROUNDS * 20, $sformatf("only %0d frames checked after the returns", n_checked));
    check(n_sessions > ROUNDS / 2, $sformatf("only %0d retry sessions started", n_sessions));
    $display("llr mode: %0d stamps of frames seen on the line, %0d of other frames, %0d stamps missing",
             n_stamps_line, n_stamps_other, stamp_due.size());
    check(n_stamps_line > 100, $sformatf("only %0d stamps of frames seen on the line", n_stamps_line));
    check(stamp_due.size() == 0, $sformatf("%0d frames seen on the line have no stamp", stamp_due.size()));
    if (failed == 0) $display("PASS llr mode_change: %0d checks", passed);
    else $display("FAIL llr mode_change: %0d of %0d checks failed", failed, passed + failed);
    $finish;
  end

endmodule
