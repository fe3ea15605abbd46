// MAC receive testbench


module tb_mrx;

  localparam integer MAX_LINES = 60000;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1 clk = ~clk;

  integer loop_mode;
  integer n_lines;
  integer valid_pct;
  integer slot_pct;
  integer msg_pct;
  integer mk_log2;
  integer max_cycles;
  integer reset_at;
  integer fd;
  integer cycle;
  integer li;
  integer bi;
  integer k;
  integer since_reset;
  integer idle_cycles;
  reg [1023:0] file_name;

  // Direct stimulus: valid, verdict, words, ctrl, poison, first, byp, age
  reg [1063:0] lines[0:MAX_LINES-1];
  reg [1239:0] beats[0:MAX_LINES-1];
  wire [1063:0] line = lines[li];
  wire [1239:0] cur = beats[bi];

  reg [79:0] time_now;
  reg [31:0] time_incr;

  // Transmit side for loopback
  reg tx_valid;
  wire tx_ready;
  reg bd_pcs_req;
  reg bd_pcs_slot_req;
  reg bd_lane_mk_debt;
  integer sched;
  integer req_beat;
  integer period;
  integer msg_count;
  wire bd_mtx_beat_valid;
  wire [1023:0] bd_mtx_beat;
  wire [15:0] bd_mtx_beat_ctrl;
  wire [3:0] bd_mtx_beat_mark;
  reg [11:0] loop_ack;
  reg loop_ack_valid;

  bd_mtx u_mtx (
      .clk                (clk),
      .rst_n              (rst_n),
      .tx_valid           (tx_valid),
      .tx_ready           (tx_ready),
      .tx_data            (cur[1023:0]),
      .tx_sop             (cur[1031:1024]),
      .tx_eop             (cur[1039:1032]),
      .tx_err             (cur[1047:1040]),
      .tx_empty           (cur[1079:1048]),
      .tx_class           (cur[1103:1080]),
      .tx_ts_req          (cur[1111:1104]),
      .tx_ts_tag          (cur[1239:1112]),
      .bd_pcs_req         (bd_pcs_req),
      .bd_pcs_slot_req    (bd_pcs_slot_req),
      .bd_pcs_slot_notice (1'b0),
      .bd_lane_mk_debt    (bd_lane_mk_debt),
      .bd_pcs_msg_wait    (1'b0),
      .bd_mtx_slot_owed   (),
      .link_up            (1'b1),
      .bd_llr_tx_link     (1'b1),
      .bd_cdc_remote_fault(1'b0),
      .bd_llr_seq         (96'd0),
      .bd_llr_replay      (16'd0),
      .bd_llr_abort       (1'b0),
      .bd_llr_purge       (1'b0),
      .bd_llr_ack         (loop_ack),
      .bd_llr_ack_valid   (loop_ack_valid),
      .time_now           (time_now),
      .bd_fenc_ts_fire    (2'd0),
      .bd_mtx_beat_valid  (bd_mtx_beat_valid),
      .bd_mtx_beat        (bd_mtx_beat),
      .bd_mtx_beat_ctrl   (bd_mtx_beat_ctrl),
      .bd_mtx_beat_mark   (bd_mtx_beat_mark),
      .bd_mtx_tx_empty    (),
      .txts_valid         (),
      .txts_tag           (),
      .txts_time          (),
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

  // Word pipe: fill slots and some idles with messages, number codewords
  reg [1023:0] pipe_words;
  reg [15:0] pipe_ctrl;
  reg pipe_valid;
  reg [2:0] pipe_beat;
  reg [11:0] pipe_age;
  reg [63:0] w;

  // Receive side inputs
  reg bd_cdc_valid;
  reg [1023:0] bd_cdc_words;
  reg [15:0] bd_cdc_ctrl;
  reg [3:0] bd_cdc_poison;
  reg bd_cdc_first;
  reg bd_cdc_byp;
  reg [11:0] bd_cdc_age;
  reg bd_cdc_verdict_valid;
  reg bd_cdc_verdict_bad;

  wire rx_valid;
  wire [1023:0] rx_data;
  wire [7:0] rx_sop;
  wire [7:0] rx_eop;
  wire [31:0] rx_empty;
  wire [23:0] rx_class;
  wire [23:0] rx_status;
  wire [95:0] rx_seq;
  wire [15:0] rx_replay;
  wire [1:0] rx_ts_valid;
  wire [5:0] rx_ts_seg;
  wire [159:0] rx_ts_time;
  wire [3:0] msg_valid;
  wire [191:0] msg;
  wire ack_valid;
  wire [11:0] ack;
  wire [6:0] held_starts;
  wire [1:0] ev_frames;
  wire [14:0] ev_bytes;
  wire [13:0] ev_bins;
  wire [1:0] ev_fcs;
  wire [1:0] ev_length;
  wire [1:0] ev_poison;
  wire [1:0] ev_retry;
  wire [1:0] ev_error;
  wire [1:0] ev_undersize;
  wire [1:0] ev_oversize;
  wire [3:0] ev_msg_drop;
  wire [4:0] ev_empty_frame;
  wire ev_verdict_bad;
  wire ev_overflow;

  bd_mrx dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bd_cdc_valid         (bd_cdc_valid),
      .bd_cdc_words         (bd_cdc_words),
      .bd_cdc_ctrl          (bd_cdc_ctrl),
      .bd_cdc_poison        (bd_cdc_poison),
      .bd_cdc_first         (bd_cdc_first),
      .bd_cdc_byp           (bd_cdc_byp),
      .bd_cdc_age           (bd_cdc_age),
      .bd_cdc_verdict_valid (bd_cdc_verdict_valid),
      .bd_cdc_verdict_bad   (bd_cdc_verdict_bad),
      .time_now             (time_now),
      .time_incr            (time_incr),
      .rx_valid             (rx_valid),
      .rx_data              (rx_data),
      .rx_sop               (rx_sop),
      .rx_eop               (rx_eop),
      .rx_empty             (rx_empty),
      .rx_class             (rx_class),
      .rx_status            (rx_status),
      .bd_mrx_rx_seq        (rx_seq),
      .bd_mrx_rx_replay     (rx_replay),
      .rx_ts_valid          (rx_ts_valid),
      .rx_ts_seg            (rx_ts_seg),
      .rx_ts_time           (rx_ts_time),
      .bd_mrx_msg_valid     (msg_valid),
      .bd_mrx_msg           (msg),
      .bd_mrx_ack_valid     (ack_valid),
      .bd_mrx_ack           (ack),
      .bd_mrx_held_starts   (held_starts),
      .bd_mrx_ev_frames     (ev_frames),
      .bd_mrx_ev_bytes      (ev_bytes),
      .bd_mrx_ev_bins       (ev_bins),
      .bd_mrx_ev_fcs        (ev_fcs),
      .bd_mrx_ev_length     (ev_length),
      .bd_mrx_ev_poison     (ev_poison),
      .bd_mrx_ev_retry      (ev_retry),
      .bd_mrx_ev_error      (ev_error),
      .bd_mrx_ev_msg_drop   (ev_msg_drop),
      .bd_mrx_ev_empty_frame(ev_empty_frame),
      .bd_mrx_ev_verdict_bad(ev_verdict_bad),
      .bd_mrx_ev_overflow   (ev_overflow),
      .bd_mrx_ev_undersize  (ev_undersize),
      .bd_mrx_ev_oversize   (ev_oversize)
  );

  // Check the held start count. A start reaches the client bus at least four cycles after it
  // enters the segment buffer, so the count four cycles back covers the starts of four beats.
  reg [6:0] held_back[0:3];
  reg [3:0] bus_back[0:3];
  reg [3:0] bus_starts;
  integer hb;
  always @(posedge clk) begin
    bus_starts = rx_valid ? 4'($countones(rx_sop)) : 4'd0;
    if (rst_n && (7'(bus_starts) + 7'(bus_back[0]) + 7'(bus_back[1]) + 7'(bus_back[2])) > held_back[3])
      $error("client bus carries %0d starts in four cycles, the MAC held %0d before them",
             bus_starts + bus_back[0] + bus_back[1] + bus_back[2], held_back[3]);
    if (rst_n && idle_cycles > 1000 && held_starts != 7'd0)
      $error("MAC holds %0d starts after 1,000 idle cycles", held_starts);
    held_back[0] <= rst_n ? held_starts : 7'd127;
    bus_back[0]  <= rst_n ? bus_starts : 4'd0;
    for (hb = 1; hb < 4; hb = hb + 1) begin
      held_back[hb] <= rst_n ? held_back[hb-1] : 7'd127;
      bus_back[hb]  <= rst_n ? bus_back[hb-1] : 4'd0;
    end
  end

  initial begin
    if (!$value$plusargs("loop=%d", loop_mode)) loop_mode = 0;
    if (!$value$plusargs("lines=%d", n_lines)) n_lines = 0;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 100;
    if (!$value$plusargs("slot_pct=%d", slot_pct)) slot_pct = 0;
    if (!$value$plusargs("msg_pct=%d", msg_pct)) msg_pct = 0;
    if (!$value$plusargs("mk_log2=%d", mk_log2)) mk_log2 = 13;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("stim=%s", file_name)) $fatal(1, "no +stim");
    if (loop_mode != 0) $readmemh(file_name, beats, 0, n_lines - 1);
    else $readmemh(file_name, lines, 0, n_lines - 1);
    if (!$value$plusargs("out=%s", file_name)) $fatal(1, "no +out");
    fd = $fopen(file_name, "w");
    period = 5 * (1 << mk_log2);
  end

  // Stimulus, pacing and time
  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_now <= time_now + {48'd0, time_incr};
    if (rst_n) since_reset <= since_reset + 1;
    else since_reset <= 0;

    // Client and request pacing for loopback
    if (tx_valid && tx_ready && rst_n) bi <= bi + 1;
    if (!(tx_valid && !tx_ready) || !rst_n)
      tx_valid <= (bi + ((tx_valid && tx_ready) ? 1 : 0) < n_lines) && loop_mode != 0 &&
                  (($urandom % 100) < valid_pct);
    bd_pcs_req <= 1'b0;
    bd_lane_mk_debt <= 1'b0;
    if (((sched + 1) * 125) / 136 != (sched * 125) / 136) begin
      if (req_beat % period == 0) bd_lane_mk_debt <= 1'b1;
      else bd_pcs_req <= 1'b1;
      req_beat <= req_beat + 1;
    end
    sched <= (sched + 1) % 136;
    if (($urandom % 100) < slot_pct) bd_pcs_slot_req <= ~bd_pcs_slot_req;

    // Move E for the loopback START words and drop its valid bit now and then
    if (($urandom % 8) == 0) loop_ack <= loop_ack + 12'd1;
    if (($urandom % 300) == 0) loop_ack_valid <= !loop_ack_valid;

    // Word pipe
    pipe_valid <= bd_mtx_beat_valid;
    pipe_words <= bd_mtx_beat;
    pipe_ctrl  <= bd_mtx_beat_ctrl;
    pipe_age   <= 12'($urandom);
    if (bd_mtx_beat_valid) begin
      for (k = 0; k < 16; k = k + 1) begin
        w = bd_mtx_beat[64*k+:64];
        if (bd_mtx_beat_ctrl[k] && (w[3:0] == 4'h7 ||
                                    (w[3:0] == 4'h1 && ($urandom % 100) < msg_pct))) begin
          w = {8'd0, 44'(msg_count), 4'(msg_count % 4 + 1), 4'h0, 4'h5};
          w[63:56] = check(w);
          pipe_words[64*k+:64] <= w;
          msg_count = msg_count + 1;
        end
      end
    end

    // Receive inputs
    if (loop_mode != 0) begin
      bd_cdc_valid <= pipe_valid && rst_n;
      bd_cdc_words <= pipe_words;
      bd_cdc_ctrl <= pipe_ctrl;
      bd_cdc_poison <= 4'd0;
      bd_cdc_first <= pipe_valid && pipe_beat == 3'd0;
      bd_cdc_byp <= 1'b0;
      bd_cdc_age <= pipe_age;
      bd_cdc_verdict_valid <= 1'b0;
      bd_cdc_verdict_bad <= 1'b0;
      if (pipe_valid) pipe_beat <= (pipe_beat == 3'd4) ? 3'd0 : pipe_beat + 3'd1;
    end else begin
      bd_cdc_valid <= rst_n && since_reset > 2 && li < n_lines && line[1063];
      bd_cdc_verdict_valid <= rst_n && since_reset > 2 && li < n_lines && line[1062];
      bd_cdc_verdict_bad <= line[1061];
      bd_cdc_words <= line[1060:37];
      bd_cdc_ctrl <= line[36:21];
      bd_cdc_poison <= line[20:17];
      bd_cdc_first <= line[16];
      bd_cdc_byp <= line[15];
      bd_cdc_age <= line[14:3];
      if (rst_n && since_reset > 2 && li < n_lines) li <= li + 1;
    end

    if (cycle == reset_at) $fwrite(fd, "R %0d\n", cycle);
    if (cycle > max_cycles) begin
      $fwrite(fd, "W %0d\n", cycle);
      $fclose(fd);
      $finish;
    end
    if (rx_valid || (bd_cdc_valid && loop_mode == 0) || (loop_mode != 0 && bi < n_lines))
      idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (idle_cycles > 2000 && cycle > 1000) begin
      $fwrite(fd, "E %0d\n", cycle);
      $fclose(fd);
      $finish;
    end
  end

  // Check field of a message word
  function automatic [7:0] check(input [63:0] word);
    reg [7:0] crc;
    reg fb;
    integer i;
    begin
      crc = 8'hFF;
      for (i = 8; i < 56; i = i + 1) begin
        fb  = crc[7] ^ word[i];
        crc = {crc[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
      end
      check = crc;
    end
  endfunction

  // Log the input stream and every output
  always @(posedge clk) begin
    if (rst_n && (bd_cdc_valid || bd_cdc_verdict_valid))
      $fwrite(
          fd,
          "I %0d %0d %0d %0d %0d %0d %0d %03h %0h %04h %0256h\n",
          cycle,
          bd_cdc_valid,
          bd_cdc_verdict_valid,
          bd_cdc_verdict_bad,
          bd_cdc_first,
          bd_cdc_byp,
          bd_cdc_poison,
          bd_cdc_age,
          time_now,
          bd_cdc_ctrl,
          bd_cdc_words
      );
    if (rst_n && rx_valid)
      $fwrite(
          fd,
          "O %0d %02h %02h %08h %06h %06h %024h %0256h %04h\n",
          cycle,
          rx_sop,
          rx_eop,
          rx_empty,
          rx_class,
          rx_status,
          rx_seq,
          rx_data,
          rx_replay
      );
    if (rst_n && rx_ts_valid != 0)
      $fwrite(
          fd,
          "T %0d %0d %0d %020h %0d %0d %020h\n",
          cycle,
          rx_ts_valid[0],
          rx_ts_seg[2:0],
          rx_ts_time[79:0],
          rx_ts_valid[1],
          rx_ts_seg[5:3],
          rx_ts_time[159:80]
      );
    for (k = 0; k < 4; k = k + 1)
    if (rst_n && msg_valid[k]) $fwrite(fd, "M %0d %0d %012h\n", cycle, k, msg[48*k+:48]);
    if (rst_n && ack_valid) $fwrite(fd, "K %0d %03h\n", cycle, ack);
    if (rst_n && (ev_frames | ev_fcs | ev_length | ev_poison | ev_retry | ev_error) != 0)
      $fwrite(
          fd,
          "S %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
          cycle,
          ev_frames,
          ev_bytes,
          ev_fcs,
          ev_length,
          ev_poison,
          ev_retry,
          ev_error,
          ev_bins
      );
    if (rst_n && (ev_msg_drop != 0 || ev_empty_frame != 0))
      $fwrite(fd, "D %0d %0d %0d\n", cycle, ev_msg_drop, ev_empty_frame);
    if (rst_n && ev_overflow) $fwrite(fd, "X %0d overflow\n", cycle);
    if (rst_n && (ev_undersize != 0 || ev_oversize != 0))
      $fwrite(fd, "L %0d %0d %0d\n", cycle, ev_undersize, ev_oversize);
  end

  // Reset, and again in mid-traffic on request
  initial begin
    cycle = 0;
    li = 0;
    bi = 0;
    sched = 0;
    req_beat = 1;
    msg_count = 0;
    since_reset = 0;
    idle_cycles = 0;
    tx_valid = 1'b0;
    bd_pcs_req = 1'b0;
    bd_pcs_slot_req = 1'b0;
    bd_lane_mk_debt = 1'b0;
    pipe_valid = 1'b0;
    pipe_beat = 3'd0;
    loop_ack = 12'hFF0;
    loop_ack_valid = 1'b1;
    bd_cdc_valid = 1'b0;
    bd_cdc_verdict_valid = 1'b0;
    time_now = 80'h0000_5678_0000_0000_0000;
    time_incr = 32'h0002_5A5A;
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    if (reset_at > 0) begin
      wait (cycle == reset_at);
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      rst_n = 1'b1;
    end
  end

endmodule
