// MAC receive

module bd_mrx (
    clk,
    rst_n,
    bd_cdc_valid,
    bd_cdc_words,
    bd_cdc_ctrl,
    bd_cdc_poison,
    bd_cdc_first,
    bd_cdc_byp,
    bd_cdc_age,
    bd_cdc_verdict_valid,
    bd_cdc_verdict_bad,
    time_now,
    time_incr,
    rx_valid,
    rx_data,
    rx_sop,
    rx_eop,
    rx_empty,
    rx_class,
    rx_status,
    bd_mrx_rx_seq,
    bd_mrx_rx_replay,
    rx_ts_valid,
    rx_ts_seg,
    rx_ts_time,
    bd_mrx_msg_valid,
    bd_mrx_msg,
    bd_mrx_ack_valid,
    bd_mrx_ack,
    bd_mrx_held_starts,
    bd_mrx_ev_frames,
    bd_mrx_ev_bytes,
    bd_mrx_ev_bins,
    bd_mrx_ev_fcs,
    bd_mrx_ev_length,
    bd_mrx_ev_poison,
    bd_mrx_ev_retry,
    bd_mrx_ev_error,
    bd_mrx_ev_undersize,
    bd_mrx_ev_oversize,
    bd_mrx_ev_msg_drop,
    bd_mrx_ev_empty_frame,
    bd_mrx_ev_verdict_bad,
    bd_mrx_ev_overflow
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // beat stream and verdicts from the crossing
  input wire bd_cdc_valid;
  input wire [BD_WORDS_W-1:0] bd_cdc_words;
  input wire [BD_WORDS_PER_BEAT-1:0] bd_cdc_ctrl;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_cdc_poison;
  input wire bd_cdc_first;
  input wire bd_cdc_byp;
  input wire [BD_BLOCKS_PER_BEAT * BD_MRX_AGE_W-1:0] bd_cdc_age;
  input wire bd_cdc_verdict_valid;
  input wire bd_cdc_verdict_bad;

  // time
  input wire [BD_TIME_W-1:0] time_now;
  input wire [BD_MRX_INCR_W-1:0] time_incr;

  // client RX bus
  output wire rx_valid;
  output wire [BD_WORDS_W-1:0] rx_data;
  output wire [BD_MRX_SEGS-1:0] rx_sop;
  output wire [BD_MRX_SEGS-1:0] rx_eop;
  output wire [BD_MRX_SEGS * BD_MRX_EMPTY_W-1:0] rx_empty;
  output wire [BD_MRX_SEGS * BD_CLASS_W-1:0] rx_class;
  output wire [BD_MRX_SEGS * BD_MRX_STATUS_W-1:0] rx_status;
  output wire [BD_MRX_SEGS * BD_SEQ_W-1:0] bd_mrx_rx_seq;
  output wire [BD_MRX_SEGS * BD_REPLAY_W-1:0] bd_mrx_rx_replay;
  output wire [BD_MRX_STAMPS-1:0] rx_ts_valid;
  output wire [BD_MRX_STAMPS * BD_MRX_SEG_IDX_W-1:0] rx_ts_seg;
  output wire [BD_MRX_STAMPS * BD_TIME_W-1:0] rx_ts_time;

  // messages, one a block
  output wire [BD_BLOCKS_PER_BEAT-1:0] bd_mrx_msg_valid;
  output wire [BD_BLOCKS_PER_BEAT * BD_MSG_W-1:0] bd_mrx_msg;
  output wire bd_mrx_ack_valid;
  output wire [BD_SEQ_W-1:0] bd_mrx_ack;

  // frame starts behind delineation that the client bus has still to carry
  output wire [BD_MRX_HELD_W-1:0] bd_mrx_held_starts;

  // statistics events
  output wire [BD_MRX_EV_W-1:0] bd_mrx_ev_frames;
  output wire [BD_MRX_EV_BYTES_W-1:0] bd_mrx_ev_bytes;
  output wire [BD_MRX_EV_BINS_W-1:0] bd_mrx_ev_bins;
  output wire [BD_MRX_EV_W-1:0] bd_mrx_ev_fcs;
  output wire [BD_MRX_EV_W-1:0] bd_mrx_ev_length;
  output wire [BD_MRX_EV_W-1:0] bd_mrx_ev_poison;
  output wire [BD_MRX_EV_W-1:0] bd_mrx_ev_retry;
  output wire [BD_MRX_EV_W-1:0] bd_mrx_ev_error;
  output wire [BD_MRX_EV_W-1:0] bd_mrx_ev_undersize;
  output wire [BD_MRX_EV_W-1:0] bd_mrx_ev_oversize;
  output wire [BD_MRX_EV_MSG_W-1:0] bd_mrx_ev_msg_drop;
  output wire [BD_MRX_EV_EMPTY_W-1:0] bd_mrx_ev_empty_frame;
  output wire bd_mrx_ev_verdict_bad;
  output wire bd_mrx_ev_overflow;

  // Delineation
  wire [BD_MRX_SE_W*BD_MRX_BEAT_SEGS-1:0] bd_mrx_delin_seg;
  wire [BD_MRX_COUNT_W-1:0] bd_mrx_delin_count;
  wire bd_mrx_delin_patch;
  wire [BD_MRX_STATUS_W-1:0] bd_mrx_delin_patch_status;
  wire bd_mrx_delin_tail_open;
  wire bd_mrx_delin_pend;
  wire bd_mrx_delin_carry_ts;
  wire bd_mrx_delin_pend_start;
  wire [BD_MRX_STAMPS-1:0] bd_mrx_delin_sof_s1;
  wire [BD_MRX_STAMPS*BD_TIME_W-1:0] bd_mrx_delin_sof_time_s1;
  wire [BD_MRX_STAMPS*BD_MRX_AGE_W-1:0] bd_mrx_delin_sof_age_s1;
  wire [BD_MRX_STAMPS-1:0] bd_mrx_delin_sof_byp_s1;

  bd_mrx_delin u_delin (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bd_cdc_valid             (bd_cdc_valid),
      .bd_cdc_words             (bd_cdc_words),
      .bd_cdc_ctrl              (bd_cdc_ctrl),
      .bd_cdc_poison            (bd_cdc_poison),
      .bd_cdc_first             (bd_cdc_first),
      .bd_cdc_byp               (bd_cdc_byp),
      .bd_cdc_age               (bd_cdc_age),
      .bd_cdc_verdict_valid     (bd_cdc_verdict_valid),
      .bd_cdc_verdict_bad       (bd_cdc_verdict_bad),
      .bd_mrx_delin_seg         (bd_mrx_delin_seg),
      .bd_mrx_delin_count       (bd_mrx_delin_count),
      .bd_mrx_delin_patch       (bd_mrx_delin_patch),
      .bd_mrx_delin_patch_status(bd_mrx_delin_patch_status),
      .bd_mrx_delin_tail_open   (bd_mrx_delin_tail_open),
      .bd_mrx_delin_pend        (bd_mrx_delin_pend),
      .bd_mrx_delin_carry_ts    (bd_mrx_delin_carry_ts),
      .bd_mrx_delin_pend_start  (bd_mrx_delin_pend_start),
      .time_now                 (time_now),
      .bd_mrx_delin_sof_s1      (bd_mrx_delin_sof_s1),
      .bd_mrx_delin_sof_time_s1 (bd_mrx_delin_sof_time_s1),
      .bd_mrx_delin_sof_age_s1  (bd_mrx_delin_sof_age_s1),
      .bd_mrx_delin_sof_byp_s1  (bd_mrx_delin_sof_byp_s1),
      .bd_mrx_msg_valid         (bd_mrx_msg_valid),
      .bd_mrx_msg               (bd_mrx_msg),
      .bd_mrx_ack_valid         (bd_mrx_ack_valid),
      .bd_mrx_ack               (bd_mrx_ack),
      .bd_mrx_ev_msg_drop       (bd_mrx_ev_msg_drop),
      .bd_mrx_ev_empty_frame    (bd_mrx_ev_empty_frame),
      .bd_mrx_ev_verdict_bad    (bd_mrx_ev_verdict_bad)
  );

  // Segment buffer
  wire                               bd_mrx_fifo_valid_s2;
  wire [BD_MRX_SE_W*BD_MRX_SEGS-1:0] bd_mrx_fifo_seg_s2;
  wire [          BD_MRX_STAMPS-1:0] bd_mrx_fifo_ts_keep_s1;

  bd_mrx_fifo u_fifo (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bd_mrx_delin_seg         (bd_mrx_delin_seg),
      .bd_mrx_delin_count       (bd_mrx_delin_count),
      .bd_mrx_delin_patch       (bd_mrx_delin_patch),
      .bd_mrx_delin_patch_status(bd_mrx_delin_patch_status),
      .bd_mrx_delin_tail_open   (bd_mrx_delin_tail_open),
      .bd_mrx_delin_pend        (bd_mrx_delin_pend),
      .bd_mrx_delin_carry_ts    (bd_mrx_delin_carry_ts),
      .bd_mrx_delin_pend_start  (bd_mrx_delin_pend_start),
      .bd_mrx_fifo_valid_s2     (bd_mrx_fifo_valid_s2),
      .bd_mrx_fifo_seg_s2       (bd_mrx_fifo_seg_s2),
      .bd_mrx_fifo_ts_keep_s1   (bd_mrx_fifo_ts_keep_s1),
      .bd_mrx_held_starts       (bd_mrx_held_starts),
      .bd_mrx_ev_overflow       (bd_mrx_ev_overflow)
  );

  // Time stamps
  wire [BD_MRX_STAMPS-1:0] bd_mrx_ts_pop;
  wire [BD_MRX_STAMPS*BD_TIME_W-1:0] bd_mrx_ts_head;

  bd_mrx_ts u_ts (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bd_mrx_delin_sof_s1     (bd_mrx_delin_sof_s1),
      .bd_mrx_delin_sof_time_s1(bd_mrx_delin_sof_time_s1),
      .bd_mrx_delin_sof_age_s1 (bd_mrx_delin_sof_age_s1),
      .bd_mrx_delin_sof_byp_s1 (bd_mrx_delin_sof_byp_s1),
      .bd_mrx_fifo_ts_keep_s1  (bd_mrx_fifo_ts_keep_s1),
      .time_incr               (time_incr),
      .bd_mrx_ts_pop           (bd_mrx_ts_pop),
      .bd_mrx_ts_head          (bd_mrx_ts_head)
  );

  // FCS check and client bus
  bd_mrx_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_mrx_fifo_valid_s2(bd_mrx_fifo_valid_s2),
      .bd_mrx_fifo_seg_s2  (bd_mrx_fifo_seg_s2),
      .bd_mrx_ts_head      (bd_mrx_ts_head),
      .bd_mrx_ts_pop       (bd_mrx_ts_pop),
      .rx_valid            (rx_valid),
      .rx_data             (rx_data),
      .rx_sop              (rx_sop),
      .rx_eop              (rx_eop),
      .rx_empty            (rx_empty),
      .rx_class            (rx_class),
      .rx_status           (rx_status),
      .bd_mrx_rx_seq       (bd_mrx_rx_seq),
      .bd_mrx_rx_replay    (bd_mrx_rx_replay),
      .rx_ts_valid         (rx_ts_valid),
      .rx_ts_seg           (rx_ts_seg),
      .rx_ts_time          (rx_ts_time),
      .bd_mrx_ev_frames    (bd_mrx_ev_frames),
      .bd_mrx_ev_bytes     (bd_mrx_ev_bytes),
      .bd_mrx_ev_bins      (bd_mrx_ev_bins),
      .bd_mrx_ev_fcs       (bd_mrx_ev_fcs),
      .bd_mrx_ev_length    (bd_mrx_ev_length),
      .bd_mrx_ev_poison    (bd_mrx_ev_poison),
      .bd_mrx_ev_retry     (bd_mrx_ev_retry),
      .bd_mrx_ev_error     (bd_mrx_ev_error),
      .bd_mrx_ev_undersize (bd_mrx_ev_undersize),
      .bd_mrx_ev_oversize  (bd_mrx_ev_oversize)
  );

endmodule
