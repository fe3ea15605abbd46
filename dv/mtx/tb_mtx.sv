// MAC transmit testbench


module tb_mtx;

  localparam integer MAX_BEATS = 40000;
  localparam integer FIRE_DELAY = 9;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1 clk = ~clk;

  // Stimulus from the generator
  reg [1351:0] beats[0:MAX_BEATS-1];
  integer n_beats;
  integer valid_pct;
  integer slot_pct;
  integer wait_pct;
  integer slot_per_mille;
  integer mk_log2;
  integer max_cycles;
  integer reset_at;
  integer resume_beat;
  integer down_from;
  integer down_to;
  integer falls;
  integer fall_from;
  integer fall_gap;
  integer fall_len;
  integer fall_phase;
  integer falls_made;
  integer fall_next;
  integer fall_end;
  integer last_take;
  reg fall_down;
  reg link_logged;
  integer slot_notice;
  integer time_events;
  integer slot_burst_at;
  integer slot_burst_len;
  integer slot_burst_every;
  integer slot_burst_beats;
  integer burst_left;
  integer burst_next;
  integer notice_ahead;
  integer wait_from;
  integer wait_to;
  integer idle_until;
  integer fd;
  integer cycle;
  integer bi;
  reg [1023:0] file_name;

  reg tx_valid;
  wire tx_ready;
  wire [1351:0] cur = beats[bi];
  reg bd_pcs_req;
  reg bd_pcs_slot_req;
  reg bd_pcs_slot_notice;
  reg bd_lane_mk_debt;
  reg bd_pcs_msg_wait;
  wire slot_owed;
  reg link_up;
  wire link_in = link_up && !fall_down;
  // Flag each beat with the link as the retry unit does with retry on
  reg link_flag;
  always @(posedge clk) link_flag <= link_in;
  reg [79:0] time_now;
  reg [31:0] time_incr;
  reg [95:0] time_draw;
  reg [1:0] bd_fenc_ts_fire;
  reg llr_abort;
  reg [11:0] llr_ack;
  reg llr_ack_valid;
  reg [11:0] ack_next;
  reg ack_valid_next;
  integer ack_step_pct;
  integer abort_at;
  integer abort_replay;
  integer open_beat;
  reg open_frame;

  wire bd_mtx_beat_valid;
  wire [1023:0] bd_mtx_beat;
  wire [15:0] bd_mtx_beat_ctrl;
  wire [3:0] bd_mtx_beat_mark;
  wire txts_valid;
  wire [15:0] txts_tag;
  wire [79:0] txts_time;
  wire [1:0] txts_replay;
  wire [1:0] ev_frames;
  wire [14:0] ev_bytes;
  wire [13:0] ev_bins;
  wire [1:0] ev_err;
  wire [1:0] ev_oversize;
  wire [1:0] ev_drop;
  wire [1:0] ev_abort;
  wire [4:0] ev_debt_paid;
  wire [4:0] ev_filler;
  wire ev_ts_lost;

  bd_mtx dut (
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
      .bd_pcs_slot_notice (bd_pcs_slot_notice),
      .bd_lane_mk_debt    (bd_lane_mk_debt),
      .bd_pcs_msg_wait    (bd_pcs_msg_wait),
      .bd_mtx_slot_owed   (slot_owed),
      .link_up            (link_in),
      .bd_cdc_remote_fault(1'b0),
      .bd_llr_seq         (cur[1335:1240]),
      .bd_llr_replay      (cur[1351:1336]),
      .bd_llr_tx_link     (link_flag),
      .bd_llr_abort       (llr_abort),
      .bd_llr_purge       (1'b0),
      .bd_llr_ack         (llr_ack),
      .bd_llr_ack_valid   (llr_ack_valid),
      .time_now           (time_now),
      .bd_fenc_ts_fire    (bd_fenc_ts_fire),
      .bd_mtx_beat_valid  (bd_mtx_beat_valid),
      .bd_mtx_beat        (bd_mtx_beat),
      .bd_mtx_beat_ctrl   (bd_mtx_beat_ctrl),
      .bd_mtx_beat_mark   (bd_mtx_beat_mark),
      .bd_mtx_tx_empty    (),
      .txts_valid         (txts_valid),
      .txts_tag           (txts_tag),
      .txts_time          (txts_time),
      .txts_replay        (txts_replay),
      .bd_mtx_ev_frames   (ev_frames),
      .bd_mtx_ev_bytes    (ev_bytes),
      .bd_mtx_ev_bins     (ev_bins),
      .bd_mtx_ev_err      (ev_err),
      .bd_mtx_ev_oversize (ev_oversize),
      .bd_mtx_ev_drop     (ev_drop),
      .bd_mtx_ev_abort    (ev_abort),
      .bd_mtx_ev_debt_paid(ev_debt_paid),
      .bd_mtx_ev_filler   (ev_filler),
      .bd_mtx_ev_ts_lost  (ev_ts_lost)
  );

  // Request schedule: 125 beats in 136 cycles, marker beat every 5N beats
  integer sched;
  integer req_beat;
  integer period;
  reg [3:0] mark_hist[0:FIRE_DELAY];
  reg req_d1;
  reg req_d2;
  reg slot_d1;
  integer k;
  integer drain;
  integer since_reset = 0;
  integer repeat_on;
  reg slot_d1_at_form;

  initial begin
    if (!$value$plusargs("stim=%s", file_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("beats=%d", n_beats)) n_beats = 0;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 100;
    if (!$value$plusargs("slot_pct=%d", slot_pct)) slot_pct = 0;
    if (!$value$plusargs("wait_pct=%d", wait_pct)) wait_pct = 0;
    if (!$value$plusargs("slot_per_mille=%d", slot_per_mille)) slot_per_mille = 0;
    if (!$value$plusargs("mk_log2=%d", mk_log2)) mk_log2 = 13;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("resume=%d", resume_beat)) resume_beat = 0;
    if (!$value$plusargs("down_from=%d", down_from)) down_from = -1;
    if (!$value$plusargs("down_to=%d", down_to)) down_to = -1;
    if (!$value$plusargs("falls=%d", falls)) falls = 0;
    if (!$value$plusargs("fall_from=%d", fall_from)) fall_from = 2000;
    if (!$value$plusargs("fall_gap=%d", fall_gap)) fall_gap = 500;
    if (!$value$plusargs("fall_len=%d", fall_len)) fall_len = 90;
    if (!$value$plusargs("slot_notice=%d", slot_notice)) slot_notice = 0;
    if (!$value$plusargs("repeat=%d", repeat_on)) repeat_on = 0;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = -1;
    if (!$value$plusargs("abort_replay=%d", abort_replay)) abort_replay = 0;
    if (!$value$plusargs("time_events=%d", time_events)) time_events = 0;
    if (!$value$plusargs("ack_step_pct=%d", ack_step_pct)) ack_step_pct = 12;
    if (!$value$plusargs("slot_burst_at=%d", slot_burst_at)) slot_burst_at = -1;
    if (!$value$plusargs("slot_burst_len=%d", slot_burst_len)) slot_burst_len = 0;
    if (!$value$plusargs("slot_burst_every=%d", slot_burst_every)) slot_burst_every = 1 << 30;
    if (!$value$plusargs("slot_burst_beats=%d", slot_burst_beats)) slot_burst_beats = 0;
    if (!$value$plusargs("wait_from=%d", wait_from)) wait_from = -1;
    if (!$value$plusargs("wait_to=%d", wait_to)) wait_to = -1;
    if (!$value$plusargs("idle_until=%d", idle_until)) idle_until = 2000;
    drain = 3000;
    if (n_beats > 0) $readmemh(file_name, beats, 0, n_beats - 1);
    if (!$value$plusargs("out=%s", file_name)) $fatal(1, "no +out");
    fd = $fopen(file_name, "w");
    period = 5 * (1 << mk_log2);
  end

  // Drive the bus, pacing and time
  always @(posedge clk) begin
    if (cycle == reset_at) $fwrite(fd, "R %0d\n", cycle);
    if (tx_valid && tx_ready && rst_n) begin
      $fwrite(fd, "A %0d %0d\n", cycle, bi);
      bi <= (repeat_on != 0 && bi + 1 == n_beats) ? 0 : bi + 1;
    end
    if (!(tx_valid && !tx_ready) || !rst_n)
      tx_valid <= ((bi + ((tx_valid && tx_ready) ? 1 : 0) < n_beats) || repeat_on != 0) &&
                                              (($urandom % 100) < valid_pct);
    if (reset_at > 0 && cycle >= reset_at && cycle <= reset_at + 5) begin
      bi <= resume_beat;
      tx_valid <= 1'b0;
    end
    // Act as the retry unit: no beat with the abort pulse, then the open frame again
    if (abort_replay != 0 && cycle == abort_at && open_frame) begin
      bi <= open_beat;
      tx_valid <= 1'b0;
    end
    // schedule
    bd_pcs_req <= 1'b0;
    bd_lane_mk_debt <= 1'b0;
    if (((sched + 1) * 125) / 136 != (sched * 125) / 136) begin
      if (req_beat % period == 0) bd_lane_mk_debt <= 1'b1;
      else bd_pcs_req <= 1'b1;
      req_beat <= req_beat + 1;
    end
    sched <= (sched + 1) % 136;
    if (($urandom % 100) < slot_pct) bd_pcs_slot_req <= ~bd_pcs_slot_req;
    else if (slot_per_mille != 0) bd_pcs_slot_req <= !bd_pcs_slot_req && (($urandom % 1000) < slot_per_mille);
    else if (slot_pct == 0) bd_pcs_slot_req <= 1'b0;
    if (slot_burst_at >= 0 && cycle >= slot_burst_at &&
        (cycle - slot_burst_at) % slot_burst_every < slot_burst_len)
      bd_pcs_slot_req <= 1'b1;
    // Hold a burst request until that many beats are formed with it, as the PCS does for a NACK
    if (slot_burst_beats > 0) begin
      burst_next = burst_left - ((req_d1 && bd_pcs_slot_req) ? 1 : 0);
      if (cycle >= slot_burst_at && (cycle - slot_burst_at) % slot_burst_every == 0)
        burst_next = slot_burst_beats;
      burst_left <= burst_next;
      bd_pcs_slot_req <= burst_next > 0;
    end
    // Give notice of a burst request slot_notice cycles ahead, and drop it as the request rises
    notice_ahead = (cycle < slot_burst_at) ? slot_burst_at - cycle :
        (slot_burst_every - (cycle - slot_burst_at) % slot_burst_every) % slot_burst_every;
    bd_pcs_slot_notice <= slot_burst_beats > 0 && slot_burst_at >= 0 && notice_ahead >= 1 &&
        notice_ahead <= slot_notice;
    // Messages wait for IDLE words in runs of about 16 cycles, or through a fixed window
    if (($urandom % 16) == 0) bd_pcs_msg_wait <= ($urandom % 100) < wait_pct;
    if (wait_from >= 0) bd_pcs_msg_wait <= (cycle >= wait_from) && (cycle < wait_to);
    req_d1 <= bd_pcs_req;
    req_d2 <= req_d1;
    slot_d1 <= bd_pcs_slot_req;
    link_up <= !(cycle >= down_from && cycle < down_to);
    llr_abort <= (cycle == abort_at);
    if (cycle == abort_at) $fwrite(fd, "C %0d\n", cycle);

    // Advance E now and then, always at the abort so that the replay sees a new value, and
    // drop the valid bit for runs of cycles, as a retry unit without a session does
    ack_next = llr_ack;
    ack_valid_next = llr_ack_valid;
    if (cycle == abort_at || ($urandom % 100) < ack_step_pct) ack_next = ack_next + 12'(1 + $urandom % 3);
    if (($urandom % 400) == 0) ack_valid_next = !ack_valid_next;
    if (abort_at > 0 && cycle >= abort_at - 300 && cycle <= abort_at + 300) ack_valid_next = 1'b1;
    if (ack_next != llr_ack || ack_valid_next != llr_ack_valid)
      $fwrite(fd, "K %0d %0d %03h\n", cycle, ack_valid_next, ack_next);
    llr_ack <= ack_next;
    llr_ack_valid <= ack_valid_next;
    time_now <= time_now + {48'd0, time_incr};
    cycle <= cycle + 1;

    // Load the counter or change its increment at random, as software may
    if (time_events != 0 && ($urandom % 1000) < time_events) begin
      if ($urandom % 2 == 0) begin
        time_draw = {$urandom, $urandom, $urandom};
        time_now <= time_draw[79:0];
        $fwrite(fd, "L %0d %020h\n", cycle, time_draw[79:0]);
      end else begin
        time_draw = {64'd0, $urandom};
        time_incr <= time_draw[31:0];
        $fwrite(fd, "I %0d %08h\n", cycle, time_draw[31:0]);
      end
    end
    if (repeat_on != 0 && cycle == max_cycles) begin
      $fwrite(fd, "E %0d\n", cycle);
      $fclose(fd);
      $finish;
    end
    if (cycle > max_cycles) begin
      $display("watchdog: %0d cycles", cycle);
      $fwrite(fd, "W %0d\n", cycle);
      $fclose(fd);
      $finish;
    end
    if (bi >= n_beats && cycle > idle_until && tx_valid == 1'b0) begin
      if (drain == 0) begin
        $fwrite(fd, "E %0d\n", cycle);
        $fclose(fd);
        $finish;
      end
    end
  end

  // Leave time to drain after the last beat
  always @(posedge clk) if (bi >= n_beats && drain > 0) drain <= drain - 1;

  // Track the beat that holds the start of the open client frame
  integer seg;
  reg open_next;
  integer open_beat_next;
  always @(posedge clk) begin
    open_next = open_frame;
    open_beat_next = open_beat;
    if (tx_valid && tx_ready) begin
      for (seg = 0; seg < 8; seg = seg + 1) begin
        if (cur[1032+seg]) open_next = 1'b0;
        if (cur[1024+seg]) begin
          open_next = 1'b1;
          open_beat_next = bi;
        end
      end
    end
    open_frame <= rst_n && open_next;
    open_beat  <= open_beat_next;
  end

  // Fire time stamps a fixed delay after the marked beat
  always @(posedge clk) begin
    mark_hist[0] <= bd_mtx_beat_valid ? bd_mtx_beat_mark : 4'd0;
    for (k = 1; k <= FIRE_DELAY; k = k + 1) mark_hist[k] <= mark_hist[k-1];
    bd_fenc_ts_fire <= 2'(mark_hist[FIRE_DELAY-1][0] + mark_hist[FIRE_DELAY-1][1] +
                          mark_hist[FIRE_DELAY-1][2] + mark_hist[FIRE_DELAY-1][3]);
    if (bd_fenc_ts_fire != 0) $fwrite(fd, "F %0d %0d %0h\n", cycle, bd_fenc_ts_fire, time_now);
  end

  // Log beats and stamps
  always @(posedge clk) begin
    if (rst_n) since_reset <= since_reset + 1;
    else since_reset <= 0;
    if (rst_n && bd_mtx_beat_valid) begin
      if (!req_d2) $fwrite(fd, "X %0d beat without request\n", cycle);
      $fwrite(fd, "B %0d %0d %04h %0h %0256h\n", cycle, slot_d1_at_form, bd_mtx_beat_ctrl,
              bd_mtx_beat_mark, bd_mtx_beat);
    end else if (rst_n && req_d2 && since_reset > 3)
      $fwrite(fd, "X %0d request without beat\n", cycle);
    if (rst_n && txts_valid)
      $fwrite(fd, "T %0d %04h %020h %0d\n", cycle, txts_tag, txts_time, txts_replay);
    if (rst_n && (ev_frames != 0 || ev_err != 0 || ev_oversize != 0 || ev_drop != 0))
      $fwrite(
          fd,
          "S %0d %0d %0d %0d %0d %0d %0h\n",
          cycle,
          ev_frames,
          ev_bytes,
          ev_err,
          ev_oversize,
          ev_drop,
          ev_bins
      );
    if (ev_debt_paid != 0) $fwrite(fd, "P %0d %0d\n", cycle, ev_debt_paid);
    if (bd_lane_mk_debt && rst_n) $fwrite(fd, "M %0d\n", cycle);
    // Note the link input where it changes and the cycles with a beat held at the input
    if (falls > 0 && link_in != link_logged) $fwrite(fd, "N %0d %0d\n", cycle, link_in);
    if (falls > 0 && rst_n && dut.u_head.u_admit.u_in.buf_full) $fwrite(fd, "H %0d\n", cycle);
    link_logged <= link_in;
    if (tx_valid && tx_ready && rst_n) last_take <= cycle;
  end

  // Drop the link against the beats at the input, for phases 0 to 3 in turn. At phase 0 the
  // MAC sees the fall in the cycle after it passed a beat straight on, and at phases 1 to 3
  // the given number of cycles after it took a beat that it still holds. The fall is placed
  // at the falling edge so that it can follow the admission of the same cycle.
  always @(negedge clk) begin
    if (fall_down && cycle >= fall_end) begin
      fall_down <= 1'b0;
      fall_next <= cycle + fall_gap;
      fall_phase <= (fall_phase + 1) % 4;
    end else if (!fall_down && falls_made < falls && cycle >= fall_from && cycle >= fall_next &&
                 rst_n) begin
      if (fall_phase == 0 ? (tx_valid && tx_ready && !dut.u_head.u_admit.u_in.buf_full && dut.u_head.u_admit.bd_mtx_space_ok) :
          fall_phase == 1 ? (tx_valid && tx_ready && !dut.u_head.u_admit.u_in.buf_full && !dut.u_head.u_admit.bd_mtx_space_ok) :
          (dut.u_head.u_admit.u_in.buf_full && !dut.u_head.u_admit.bd_mtx_space_ok && cycle - last_take == fall_phase - 1)) begin
        fall_down <= 1'b1;
        fall_end <= cycle + fall_len;
        falls_made <= falls_made + 1;
        $fwrite(fd, "G %0d %0d\n", cycle, fall_phase);
      end
    end
  end

  // Log the debt and the message wait where they change
  reg [8:0] debt_logged = 9'd0;
  reg wait_logged = 1'b0;
  wire [8:0] debt_now = {1'b0, dut.u_head.u_group.debt_mk} + {1'b0, dut.u_head.u_group.debt_slot};
  always @(posedge clk) begin
    if (rst_n && debt_now != debt_logged) $fwrite(fd, "D %0d %0d\n", cycle, debt_now);
    if (rst_n && bd_pcs_msg_wait != wait_logged) $fwrite(fd, "Q %0d %0d\n", cycle, bd_pcs_msg_wait);
    debt_logged <= rst_n ? debt_now : 9'd0;
    wait_logged <= rst_n && bd_pcs_msg_wait;
  end

  // Slot request as sampled when the beat was formed
  always @(posedge clk) if (req_d1) slot_d1_at_form <= bd_pcs_slot_req;

  // Reset, and again in mid-traffic on request
  initial begin
    cycle = 0;
    bi = 0;
    sched = 0;
    req_beat = 1;
    tx_valid = 1'b0;
    bd_pcs_req = 1'b0;
    bd_pcs_slot_req = 1'b0;
    bd_pcs_slot_notice = 1'b0;
    bd_lane_mk_debt = 1'b0;
    bd_pcs_msg_wait = 1'b0;
    link_up = 1'b1;
    fall_down = 1'b0;
    fall_phase = 0;
    falls_made = 0;
    fall_next = 0;
    fall_end = 0;
    last_take = 0;
    link_logged = 1'b1;
    time_now = 80'h1234_0000_0000_0000_0000;
    time_incr = 32'h0002_5A5A;
    bd_fenc_ts_fire = 2'd0;
    llr_abort = 1'b0;
    llr_ack = 12'h5A0;
    llr_ack_valid = 1'b1;
    open_frame = 1'b0;
    open_beat = 0;
    req_d1 = 1'b0;
    req_d2 = 1'b0;
    slot_d1 = 1'b0;
    slot_d1_at_form = 1'b0;
    burst_left = 0;
    for (k = 0; k <= FIRE_DELAY; k = k + 1) mark_hist[k] = 4'd0;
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
