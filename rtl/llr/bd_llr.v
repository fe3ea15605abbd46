// Link-level retry

module bd_llr (
    clk,
    rst_n,
    rst_first,
    cfg_retry_en,
    cfg_llr_ack_frames,
    cfg_llr_ack_time,
    cfg_llr_replay_timeout,
    cfg_llr_nack_resend,
    cfg_llr_refresh,
    link_up,
    bd_cdc_remote_fault,
    tx_valid,
    tx_ready,
    tx_sop,
    tx_eop,
    bd_cbf_tx_valid,
    bd_cbf_tx_data,
    bd_cbf_tx_sop,
    bd_cbf_tx_eop,
    bd_cbf_tx_err,
    bd_cbf_tx_empty,
    bd_cbf_tx_class,
    bd_cbf_tx_ts_req,
    bd_cbf_tx_ts_tag,
    bd_llr_tx_ready,
    bd_llr_tx_valid,
    bd_llr_tx_data,
    bd_llr_tx_sop,
    bd_llr_tx_eop,
    bd_llr_tx_err,
    bd_llr_tx_empty,
    bd_llr_tx_class,
    bd_llr_tx_ts_req,
    bd_llr_tx_ts_tag,
    bd_llr_tx_link,
    bd_llr_seq,
    bd_llr_replay,
    bd_llr_abort,
    bd_llr_purge,
    bd_mtx_tx_ready,
    bd_mtx_tx_empty,
    bd_mrx_rx_valid,
    bd_mrx_rx_data,
    bd_mrx_rx_sop,
    bd_mrx_rx_eop,
    bd_mrx_rx_empty,
    bd_mrx_rx_class,
    bd_mrx_rx_status,
    bd_mrx_rx_seq,
    bd_mrx_rx_replay,
    bd_mrx_ts_valid,
    bd_mrx_ts_seg,
    bd_mrx_ts_time,
    rx_valid,
    rx_data,
    rx_sop,
    rx_eop,
    rx_empty,
    rx_class,
    rx_status,
    rx_ts_valid,
    rx_ts_seg,
    rx_ts_time,
    rx_ts_replay,
    bd_mrx_msg_valid,
    bd_mrx_msg,
    bd_mrx_ack_valid,
    bd_mrx_ack,
    bd_mrx_held_starts,
    bd_cdc_nack_valid,
    bd_cdc_nack_msg,
    bd_cdc_uncorr,
    bd_llr_msg_valid,
    bd_llr_msg_data,
    bd_llr_msg_urgent,
    bd_llr_msg_nack,
    bd_llr_ack,
    bd_llr_ack_valid,
    bd_pcs_msg_ready,
    bd_cbf_cr_due,
    bd_cbf_cr_urgent,
    bd_cbf_cr_class,
    bd_cbf_cr_count,
    bd_cbf_cr_ahead,
    bd_llr_cr_sent,
    bd_llr_cr_sent_class,
    bd_llr_cr_sent_count,
    bd_llr_cr_sent_ahead,
    bd_llr_refresh,
    bd_cbf_hold_init_ack,
    bd_llr_tx_session_up,
    bd_llr_tx_init_done,
    bd_llr_rx_init,
    bd_llr_rx_reset_mark,
    bd_llr_link_drop,
    bd_llr_ev_nack_sent,
    bd_llr_ev_nack_taken,
    bd_llr_ev_replay,
    bd_llr_ev_timeout,
    bd_llr_ev_dup,
    bd_llr_ev_future,
    bd_llr_ev_init,
    bd_llr_ev_link_drop,
    bd_llr_alarm_timeout
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  // Clock, reset and configuration
  input wire clk;
  input wire rst_n;
  input wire rst_first;
  input wire cfg_retry_en;
  input wire [BD_LLR_ACK_FRAMES_W-1:0] cfg_llr_ack_frames;
  input wire [BD_LLR_TIMER_W-1:0] cfg_llr_ack_time;
  input wire [BD_LLR_TIMEOUT_W-1:0] cfg_llr_replay_timeout;
  input wire [BD_LLR_TIMER_W-1:0] cfg_llr_nack_resend;
  input wire [BD_LLR_TIMER_W-1:0] cfg_llr_refresh;
  input wire link_up;
  input wire bd_cdc_remote_fault;

  // Client TX hand-over, watched
  input wire tx_valid;
  input wire tx_ready;
  input wire [BD_LLR_SEGS-1:0] tx_sop;
  input wire [BD_LLR_SEGS-1:0] tx_eop;

  // TX from the credit unit
  input wire bd_cbf_tx_valid;
  input wire [BD_WORDS_W-1:0] bd_cbf_tx_data;
  input wire [BD_LLR_SEGS-1:0] bd_cbf_tx_sop;
  input wire [BD_LLR_SEGS-1:0] bd_cbf_tx_eop;
  input wire [BD_LLR_SEGS-1:0] bd_cbf_tx_err;
  input wire [BD_LLR_EMPTY_BUS_W-1:0] bd_cbf_tx_empty;
  input wire [BD_LLR_CLASS_BUS_W-1:0] bd_cbf_tx_class;
  input wire [BD_LLR_SEGS-1:0] bd_cbf_tx_ts_req;
  input wire [BD_LLR_TAG_BUS_W-1:0] bd_cbf_tx_ts_tag;
  output wire bd_llr_tx_ready;

  // TX to the MAC
  output wire bd_llr_tx_valid;
  output wire [BD_WORDS_W-1:0] bd_llr_tx_data;
  output wire [BD_LLR_SEGS-1:0] bd_llr_tx_sop;
  output wire [BD_LLR_SEGS-1:0] bd_llr_tx_eop;
  output wire [BD_LLR_SEGS-1:0] bd_llr_tx_err;
  output wire [BD_LLR_EMPTY_BUS_W-1:0] bd_llr_tx_empty;
  output wire [BD_LLR_CLASS_BUS_W-1:0] bd_llr_tx_class;
  output wire [BD_LLR_SEGS-1:0] bd_llr_tx_ts_req;
  output wire [BD_LLR_TAG_BUS_W-1:0] bd_llr_tx_ts_tag;
  output wire bd_llr_tx_link;
  output wire [BD_LLR_SEQ_BUS_W-1:0] bd_llr_seq;
  output wire [BD_LLR_REPLAY_BUS_W-1:0] bd_llr_replay;
  output wire bd_llr_abort;
  output reg bd_llr_purge;
  input wire bd_mtx_tx_ready;
  input wire bd_mtx_tx_empty;

  // RX from the MAC
  input wire bd_mrx_rx_valid;
  input wire [BD_WORDS_W-1:0] bd_mrx_rx_data;
  input wire [BD_LLR_SEGS-1:0] bd_mrx_rx_sop;
  input wire [BD_LLR_SEGS-1:0] bd_mrx_rx_eop;
  input wire [BD_LLR_EMPTY_BUS_W-1:0] bd_mrx_rx_empty;
  input wire [BD_LLR_CLASS_BUS_W-1:0] bd_mrx_rx_class;
  input wire [BD_LLR_STATUS_BUS_W-1:0] bd_mrx_rx_status;
  input wire [BD_LLR_SEQ_BUS_W-1:0] bd_mrx_rx_seq;
  input wire [BD_LLR_REPLAY_BUS_W-1:0] bd_mrx_rx_replay;
  input wire [BD_LLR_STAMPS-1:0] bd_mrx_ts_valid;
  input wire [BD_LLR_TS_SEG_BUS_W-1:0] bd_mrx_ts_seg;
  input wire [BD_LLR_TS_TIME_BUS_W-1:0] bd_mrx_ts_time;

  // RX to the client
  output wire rx_valid;
  output wire [BD_WORDS_W-1:0] rx_data;
  output wire [BD_LLR_SEGS-1:0] rx_sop;
  output wire [BD_LLR_SEGS-1:0] rx_eop;
  output wire [BD_LLR_EMPTY_BUS_W-1:0] rx_empty;
  output wire [BD_LLR_CLASS_BUS_W-1:0] rx_class;
  output wire [BD_LLR_STATUS_BUS_W-1:0] rx_status;
  output wire [BD_LLR_STAMPS-1:0] rx_ts_valid;
  output wire [BD_LLR_TS_SEG_BUS_W-1:0] rx_ts_seg;
  output wire [BD_LLR_TS_TIME_BUS_W-1:0] rx_ts_time;
  output wire [BD_LLR_TS_REPLAY_BUS_W-1:0] rx_ts_replay;

  // Messages received
  input wire [BD_LLR_MSGS-1:0] bd_mrx_msg_valid;
  input wire [BD_LLR_MSG_BUS_W-1:0] bd_mrx_msg;
  input wire bd_mrx_ack_valid;
  input wire [BD_SEQ_W-1:0] bd_mrx_ack;
  input wire [BD_LLR_HELD_W-1:0] bd_mrx_held_starts;
  input wire bd_cdc_nack_valid;
  input wire [BD_MSG_W-1:0] bd_cdc_nack_msg;
  input wire bd_cdc_uncorr;

  // Messages sent
  output wire bd_llr_msg_valid;
  output wire [BD_MSG_W-1:0] bd_llr_msg_data;
  output wire bd_llr_msg_urgent;
  output wire bd_llr_msg_nack;
  output reg [BD_SEQ_W-1:0] bd_llr_ack;
  output reg bd_llr_ack_valid;
  input wire bd_pcs_msg_ready;

  // Credit unit
  input wire bd_cbf_cr_due;
  input wire bd_cbf_cr_urgent;
  input wire [BD_CLASS_W-1:0] bd_cbf_cr_class;
  input wire [BD_MSG_COUNT_W-1:0] bd_cbf_cr_count;
  input wire bd_cbf_cr_ahead;
  output wire bd_llr_cr_sent;
  output wire [BD_CLASS_W-1:0] bd_llr_cr_sent_class;
  output wire [BD_MSG_COUNT_W-1:0] bd_llr_cr_sent_count;
  output wire bd_llr_cr_sent_ahead;
  output wire bd_llr_refresh;
  input wire bd_cbf_hold_init_ack;
  output wire bd_llr_tx_session_up;
  output wire bd_llr_tx_init_done;
  output wire bd_llr_rx_init;
  output wire bd_llr_rx_reset_mark;
  output wire bd_llr_link_drop;

  // Events
  output wire bd_llr_ev_nack_sent;
  output wire bd_llr_ev_nack_taken;
  output wire bd_llr_ev_replay;
  output wire bd_llr_ev_timeout;
  output wire [BD_LLR_SEG_W:0] bd_llr_ev_dup;
  output wire bd_llr_ev_future;
  output wire bd_llr_ev_init;
  output wire [BD_LLR_SEG_W:0] bd_llr_ev_link_drop;
  output wire bd_llr_alarm_timeout;

  localparam integer NACKS = BD_LLR_MSGS + 1;

  // Register the mode, the link state and the received messages. The mode
  // resets to off, which is also the reset value of its control bit.
  reg retry_on;
  reg retry_was;
  reg link_ok;
  reg uncorr;
  reg [NACKS-1:0] msg_valid;
  reg [NACKS*BD_MSG_W-1:0] msg;
  reg start_ack_valid;
  reg [BD_SEQ_W-1:0] start_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_on <= 1'b0;
      retry_was <= 1'b0;
      link_ok <= 1'b0;
      uncorr <= 1'b0;
      msg_valid <= {NACKS{1'b0}};
      start_ack_valid <= 1'b0;
    end else begin
      retry_on <= cfg_retry_en;
      retry_was <= retry_on;
      link_ok <= link_up && !bd_cdc_remote_fault;
      uncorr <= bd_cdc_uncorr;
      msg_valid <= {bd_mrx_msg_valid, bd_cdc_nack_valid};
      start_ack_valid <= bd_mrx_ack_valid;
    end
  end

  always @(posedge clk) begin
    msg <= {bd_mrx_msg, bd_cdc_nack_msg};
    start_ack <= bd_mrx_ack;
  end

  // Sort the messages by kind; the early copy is slot 0 and carries NACKs only
  reg [NACKS-1:0] nack_valid;
  reg [NACKS*BD_SEQ_W-1:0] nack_seq;
  reg [NACKS*BD_MSG_EVENT_W-1:0] nack_event;
  reg [BD_LLR_MSGS-1:0] ack_valid;
  reg [BD_LLR_MSGS*BD_SEQ_W-1:0] ack_seq;
  reg init_valid;
  reg [BD_MSG_EPOCH_W-1:0] init_epoch;
  reg init_ack_valid;
  reg [BD_MSG_EPOCH_W-1:0] init_ack_epoch;
  // Only the kind and the fields that the sender uses are read
  // verilator lint_off UNUSEDSIGNAL
  reg [BD_MSG_W-1:0] one;
  // verilator lint_on UNUSEDSIGNAL
  integer m;

  always @(*) begin
    ack_valid = {BD_LLR_MSGS{1'b0}};
    ack_seq = {(BD_LLR_MSGS * BD_SEQ_W) {1'b0}};
    init_valid = 1'b0;
    init_epoch = {BD_MSG_EPOCH_W{1'b0}};
    init_ack_valid = 1'b0;
    init_ack_epoch = {BD_MSG_EPOCH_W{1'b0}};
    for (m = 0; m < NACKS; m = m + 1) begin
      one = msg[BD_MSG_W*m+:BD_MSG_W];
      nack_valid[m] = msg_valid[m] && (one[BD_LLR_PL_KIND+:4] == BD_MSG_NACK);
      nack_seq[BD_SEQ_W*m+:BD_SEQ_W] = one[BD_LLR_PL_SEQ+:BD_SEQ_W];
      nack_event[BD_MSG_EVENT_W*m+:BD_MSG_EVENT_W] = one[BD_LLR_PL_EVENT+:BD_MSG_EVENT_W];
      if (m > 0 && msg_valid[m]) begin
        if (one[BD_LLR_PL_KIND+:4] == BD_MSG_ACK_CREDIT) begin
          ack_valid[m-1] = 1'b1;
          ack_seq[BD_SEQ_W*(m-1)+:BD_SEQ_W] = one[BD_LLR_PL_SEQ+:BD_SEQ_W];
        end
        if (one[BD_LLR_PL_KIND+:4] == BD_MSG_INIT) begin
          init_valid = 1'b1;
          init_epoch = one[BD_LLR_PL_EPOCH+:BD_MSG_EPOCH_W];
        end
        if (one[BD_LLR_PL_KIND+:4] == BD_MSG_INIT_ACK) begin
          init_ack_valid = 1'b1;
          init_ack_epoch = one[BD_LLR_PL_EPOCH+:BD_MSG_EPOCH_W];
        end
      end
    end
  end

  // Sessions
  wire tx_up;
  wire tx_start;
  wire rx_up;
  wire rx_start;
  wire drop;
  wire drop_local;
  wire init_due;
  wire [BD_MSG_EPOCH_W-1:0] tx_epoch;
  wire init_ack_due;
  wire [BD_MSG_EPOCH_W-1:0] rx_epoch;
  wire init_sent;
  wire init_ack_sent;
  wire link_rx_init;

  bd_llr_sess u_sess (
      .clk                (clk),
      .rst_n              (rst_n),
      .retry_on           (retry_on),
      .link_ok            (link_ok),
      .cfg_llr_nack_resend(cfg_llr_nack_resend),
      .init_valid         (init_valid),
      .init_epoch         (init_epoch),
      .init_ack_valid     (init_ack_valid),
      .init_ack_epoch     (init_ack_epoch),
      .init_sent          (init_sent),
      .init_ack_sent      (init_ack_sent),
      .tx_up              (tx_up),
      .tx_start           (tx_start),
      .rx_up              (rx_up),
      .rx_start           (rx_start),
      .drop               (drop),
      .drop_local         (drop_local),
      .init_due           (init_due),
      .tx_epoch           (tx_epoch),
      .init_ack_due       (init_ack_due),
      .rx_epoch           (rx_epoch),
      .session_up         (bd_llr_tx_session_up),
      .init_done          (bd_llr_tx_init_done),
      .rx_init            (link_rx_init),
      .link_drop          (bd_llr_link_drop)
  );

  // Apply a receive session start in line order. The INIT overtakes the frame starts that the
  // MAC still holds, so the start waits until they are judged in the session they were sent in.
  // The wait also follows the MAC's own count down, so a start that the MAC drops is not awaited.
  reg [BD_LLR_HELD_W-1:0] held_seen;
  reg held_none;
  reg [BD_LLR_HELD_W-1:0] ahead;
  reg ahead_none;
  reg rx_wait;
  reg rx_live;
  reg [BD_LLR_SEG_W:0] bus_starts;
  integer b;

  always @(*) begin
    bus_starts = {(BD_LLR_SEG_W + 1) {1'b0}};
    for (b = 0; b < BD_LLR_SEGS; b = b + 1) begin
      if (bd_mrx_rx_valid && bd_mrx_rx_sop[b]) bus_starts = bus_starts + 1'b1;
    end
  end

  // Count down the starts still ahead, bounded by what the MAC holds
  wire [BD_LLR_HELD_W-1:0] ahead_now = rx_start ? held_seen : ahead;
  wire [BD_LLR_HELD_W-1:0] bus_wide = {{(BD_LLR_HELD_W - BD_LLR_SEG_W - 1) {1'b0}}, bus_starts};
  wire [BD_LLR_HELD_W-1:0] ahead_left = (ahead_now > bus_wide) ? ahead_now - bus_wide :
      {BD_LLR_HELD_W{1'b0}};
  wire [BD_LLR_HELD_W-1:0] held_left = (held_seen > bus_wide) ? held_seen - bus_wide :
      {BD_LLR_HELD_W{1'b0}};
  wire [BD_LLR_HELD_W-1:0] ahead_next = (ahead_left < held_left) ? ahead_left : held_left;
  wire rx_apply = rx_up && (rx_start ? held_none : (rx_wait && ahead_none));
  wire rx_waiting = rx_up && (rx_start || rx_wait) && !rx_apply;

  // Rebase the credit counts and answer the INIT only once the start applies, so that a frame
  // delivered from the session before is counted in that session
  assign bd_llr_rx_init = retry_on ? rx_apply : link_rx_init;

  // The frame path keeps the session it had until the start applies. The message path sees the
  // session down meanwhile, so that it sends no ACK or NACK with the E of either session.
  wire rx_up_line = rx_up && (rx_live || rx_apply);
  wire rx_up_msg = rx_up_line && !rx_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_seen <= {BD_LLR_HELD_W{1'b0}};
      held_none <= 1'b1;
      ahead <= {BD_LLR_HELD_W{1'b0}};
      ahead_none <= 1'b1;
      rx_wait <= 1'b0;
      rx_live <= 1'b0;
    end else begin
      held_seen <= bd_mrx_held_starts;
      held_none <= (bd_mrx_held_starts == {BD_LLR_HELD_W{1'b0}});
      ahead <= ahead_next;
      ahead_none <= (ahead_next == {BD_LLR_HELD_W{1'b0}});
      rx_wait <= rx_waiting;
      rx_live <= rx_up_line;
    end
  end

  // Treat every change of mode like a drop of the send session. The queue and the rest of the
  // client frame are discarded and the frame open toward the MAC is ended, so that no frame of
  // one mode is continued by beats of the other.
  wire mode_change = (retry_on != retry_was);

  // Have the MAC discard what it holds when the mode changes while the link is down. None of
  // it has started on the line, and none of it may leave under the new mode.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bd_llr_purge <= 1'b0;
    else bd_llr_purge <= mode_change && !link_ok;
  end

  // Transmit
  bd_llr_tx u_tx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .retry_on              (retry_on),
      .link_ok               (link_ok),
      .session_up            (tx_up),
      .session_start         (tx_start),
      .session_drop          ((drop && retry_on) || mode_change),
      .cfg_llr_replay_timeout(cfg_llr_replay_timeout),
      .tx_valid              (tx_valid),
      .tx_ready              (tx_ready),
      .tx_sop                (tx_sop),
      .tx_eop                (tx_eop),
      .bd_cbf_tx_valid       (bd_cbf_tx_valid),
      .bd_cbf_tx_data        (bd_cbf_tx_data),
      .bd_cbf_tx_sop         (bd_cbf_tx_sop),
      .bd_cbf_tx_eop         (bd_cbf_tx_eop),
      .bd_cbf_tx_err         (bd_cbf_tx_err),
      .bd_cbf_tx_empty       (bd_cbf_tx_empty),
      .bd_cbf_tx_class       (bd_cbf_tx_class),
      .bd_cbf_tx_ts_req      (bd_cbf_tx_ts_req),
      .bd_cbf_tx_ts_tag      (bd_cbf_tx_ts_tag),
      .bd_llr_tx_ready       (bd_llr_tx_ready),
      .bd_llr_tx_valid       (bd_llr_tx_valid),
      .bd_llr_tx_data        (bd_llr_tx_data),
      .bd_llr_tx_sop         (bd_llr_tx_sop),
      .bd_llr_tx_eop         (bd_llr_tx_eop),
      .bd_llr_tx_err         (bd_llr_tx_err),
      .bd_llr_tx_empty       (bd_llr_tx_empty),
      .bd_llr_tx_class       (bd_llr_tx_class),
      .bd_llr_tx_ts_req      (bd_llr_tx_ts_req),
      .bd_llr_tx_ts_tag      (bd_llr_tx_ts_tag),
      .bd_llr_tx_link        (bd_llr_tx_link),
      .bd_llr_seq            (bd_llr_seq),
      .bd_llr_replay         (bd_llr_replay),
      .bd_llr_abort          (bd_llr_abort),
      .bd_mtx_tx_ready       (bd_mtx_tx_ready),
      .nack_valid            (nack_valid),
      .nack_seq              (nack_seq),
      .nack_event            (nack_event),
      .ack_valid             (ack_valid),
      .ack_seq               (ack_seq),
      .start_ack_valid       (start_ack_valid),
      .start_ack_seq         (start_ack),
      .ev_nack_taken         (bd_llr_ev_nack_taken),
      .ev_replay             (bd_llr_ev_replay),
      .ev_timeout            (bd_llr_ev_timeout)
  );

  // Receive
  wire [BD_SEQ_W-1:0] expected;
  wire [1:0] advance;
  wire ev_future;
  wire ev_corrupt;

  bd_llr_rx u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_first       (rst_first),
      .retry_on        (retry_on),
      .link_ok         (link_ok),
      .session_up      (rx_up_line),
      .session_start   (rx_apply),
      .session_drop    (drop_local && retry_on),
      .bd_mrx_rx_valid (bd_mrx_rx_valid),
      .bd_mrx_rx_data  (bd_mrx_rx_data),
      .bd_mrx_rx_sop   (bd_mrx_rx_sop),
      .bd_mrx_rx_eop   (bd_mrx_rx_eop),
      .bd_mrx_rx_empty (bd_mrx_rx_empty),
      .bd_mrx_rx_class (bd_mrx_rx_class),
      .bd_mrx_rx_status(bd_mrx_rx_status),
      .bd_mrx_rx_seq   (bd_mrx_rx_seq),
      .bd_mrx_rx_replay(bd_mrx_rx_replay),
      .bd_mrx_ts_valid (bd_mrx_ts_valid),
      .bd_mrx_ts_seg   (bd_mrx_ts_seg),
      .bd_mrx_ts_time  (bd_mrx_ts_time),
      .rx_valid        (rx_valid),
      .rx_data         (rx_data),
      .rx_sop          (rx_sop),
      .rx_eop          (rx_eop),
      .rx_empty        (rx_empty),
      .rx_class        (rx_class),
      .rx_status       (rx_status),
      .rx_ts_valid     (rx_ts_valid),
      .rx_ts_seg       (rx_ts_seg),
      .rx_ts_time      (rx_ts_time),
      .rx_ts_replay    (rx_ts_replay),
      .reset_mark      (bd_llr_rx_reset_mark),
      .expected        (expected),
      .advance         (advance),
      .ev_dup          (bd_llr_ev_dup),
      .ev_future       (ev_future),
      .ev_corrupt      (ev_corrupt),
      .ev_link_drop    (bd_llr_ev_link_drop)
  );

  assign bd_llr_ev_future = ev_future;

  // Copy E for the ACK_CREDIT words queued in the PCS. It follows E in every cycle, not only while
  // the receive session is up, as the offer does, so a session start also clears a queued ACK.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bd_llr_ack <= {BD_SEQ_W{1'b0}};
    else bd_llr_ack <= expected;
  end

  // Let START words carry E while the receive session is up. The valid bit is
  // low in the first cycle of a session, while the copy above still holds the
  // E of the session before, so no START word formed after the session starts
  // carries an old E.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bd_llr_ack_valid <= 1'b0;
    else bd_llr_ack_valid <= retry_on && rx_up_msg && !rx_apply;
  end

  // Hold the INIT of a new session until the MAC has sent every beat of the
  // session before, and the ABORT of a frame cut at the drop. The PCS places an
  // INIT ahead of the beats that the MAC still holds. The empty flag is read
  // from the fourth cycle after the drop, once the ABORT is inside the MAC.
  localparam [1:0] DRAIN_CYCLES = 2'd3;
  reg [1:0] drain_count;
  reg drain_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count <= 2'd0;
      drain_wait  <= 1'b0;
    end else if (drop || mode_change) begin
      drain_count <= DRAIN_CYCLES;
      drain_wait  <= 1'b1;
    end else if (drain_count != 2'd0) begin
      drain_count <= drain_count - 1'b1;
    end else if (bd_mtx_tx_empty) begin
      drain_wait <= 1'b0;
    end
  end

  // Messages
  bd_llr_msg u_msg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .retry_on            (retry_on),
      .rx_up               (rx_up_msg),
      .rx_start            (rx_apply),
      .link_session        (bd_llr_tx_session_up),
      .cfg_llr_ack_frames  (cfg_llr_ack_frames),
      .cfg_llr_ack_time    (cfg_llr_ack_time),
      .cfg_llr_nack_resend (cfg_llr_nack_resend),
      .cfg_llr_refresh     (cfg_llr_refresh),
      .expected            (expected),
      .advance             (advance),
      .ev_dup              (bd_llr_ev_dup),
      .ev_future           (ev_future),
      .ev_corrupt          (ev_corrupt),
      .uncorr              (uncorr),
      .init_due            (init_due && !drain_wait),
      .tx_epoch            (tx_epoch),
      .init_ack_due        (init_ack_due && !rx_waiting),
      .rx_epoch            (rx_epoch),
      .bd_cbf_hold_init_ack(bd_cbf_hold_init_ack),
      .bd_cbf_cr_due       (bd_cbf_cr_due),
      .bd_cbf_cr_urgent    (bd_cbf_cr_urgent),
      .bd_cbf_cr_class     (bd_cbf_cr_class),
      .bd_cbf_cr_count     (bd_cbf_cr_count),
      .bd_cbf_cr_ahead     (bd_cbf_cr_ahead),
      .bd_llr_msg_valid    (bd_llr_msg_valid),
      .bd_llr_msg_data     (bd_llr_msg_data),
      .bd_llr_msg_urgent   (bd_llr_msg_urgent),
      .bd_llr_msg_nack     (bd_llr_msg_nack),
      .bd_pcs_msg_ready    (bd_pcs_msg_ready),
      .bd_llr_cr_sent      (bd_llr_cr_sent),
      .bd_llr_cr_sent_class(bd_llr_cr_sent_class),
      .bd_llr_cr_sent_count(bd_llr_cr_sent_count),
      .bd_llr_cr_sent_ahead(bd_llr_cr_sent_ahead),
      .bd_llr_refresh      (bd_llr_refresh),
      .init_sent           (init_sent),
      .init_ack_sent       (init_ack_sent),
      .ev_nack_sent        (bd_llr_ev_nack_sent),
      .ev_init_sent        (bd_llr_ev_init)
  );

  assign bd_llr_alarm_timeout = bd_llr_ev_timeout;

endmodule
