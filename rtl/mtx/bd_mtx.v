// MAC transmit

module bd_mtx (
    clk,
    rst_n,
    tx_valid,
    tx_ready,
    tx_data,
    tx_sop,
    tx_eop,
    tx_err,
    tx_empty,
    tx_class,
    tx_ts_req,
    tx_ts_tag,
    bd_pcs_req,
    bd_pcs_slot_req,
    bd_pcs_slot_notice,
    bd_lane_mk_debt,
    bd_pcs_msg_wait,
    bd_mtx_slot_owed,
    link_up,
    bd_cdc_remote_fault,
    bd_llr_seq,
    bd_llr_replay,
    bd_llr_tx_link,
    bd_llr_abort,
    bd_llr_purge,
    bd_llr_ack,
    bd_llr_ack_valid,
    time_now,
    bd_fenc_ts_fire,
    bd_mtx_beat_valid,
    bd_mtx_beat,
    bd_mtx_beat_ctrl,
    bd_mtx_beat_mark,
    bd_mtx_tx_empty,
    txts_valid,
    txts_tag,
    txts_time,
    txts_replay,
    bd_mtx_ev_frames,
    bd_mtx_ev_bytes,
    bd_mtx_ev_bins,
    bd_mtx_ev_err,
    bd_mtx_ev_oversize,
    bd_mtx_ev_drop,
    bd_mtx_ev_abort,
    bd_mtx_ev_debt_paid,
    bd_mtx_ev_filler,
    bd_mtx_ev_ts_lost
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // client TX bus
  input wire tx_valid;
  output wire tx_ready;
  input wire [BD_MTX_DATA_W-1:0] tx_data;
  input wire [BD_MTX_SEGS-1:0] tx_sop;
  input wire [BD_MTX_SEGS-1:0] tx_eop;
  input wire [BD_MTX_SEGS-1:0] tx_err;
  input wire [BD_MTX_EMPTY_W-1:0] tx_empty;
  input wire [BD_MTX_CLASSES_W-1:0] tx_class;
  input wire [BD_MTX_SEGS-1:0] tx_ts_req;
  input wire [BD_MTX_TAGS_W-1:0] tx_ts_tag;

  // pacing, slots and markers
  input wire bd_pcs_req;
  input wire bd_pcs_slot_req;
  input wire bd_pcs_slot_notice;
  input wire bd_lane_mk_debt;
  input wire bd_pcs_msg_wait;
  output wire bd_mtx_slot_owed;

  // link state
  input wire link_up;
  input wire bd_cdc_remote_fault;

  // retry unit
  input wire [BD_MTX_SEQS_W-1:0] bd_llr_seq;
  input wire [BD_MTX_REPLAYS_W-1:0] bd_llr_replay;
  input wire bd_llr_tx_link;
  input wire bd_llr_abort;
  input wire bd_llr_purge;
  input wire [BD_SEQ_W-1:0] bd_llr_ack;
  input wire bd_llr_ack_valid;

  // time
  input wire [BD_MTX_TIME_W-1:0] time_now;
  input wire [BD_MTX_FIRE_W-1:0] bd_fenc_ts_fire;

  // beat out
  output wire bd_mtx_beat_valid;
  output wire [BD_WORDS_W-1:0] bd_mtx_beat;
  output wire [BD_WORDS_PER_BEAT-1:0] bd_mtx_beat_ctrl;
  output wire [BD_BLOCKS_PER_BEAT-1:0] bd_mtx_beat_mark;
  output wire bd_mtx_tx_empty;

  // TX time stamps
  output wire txts_valid;
  output wire [BD_MTX_TAG_W-1:0] txts_tag;
  output wire [BD_MTX_TIME_W-1:0] txts_time;
  output wire [BD_REPLAY_W-1:0] txts_replay;

  // statistics events
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_frames;
  output wire [BD_MTX_EV_BYTES_W-1:0] bd_mtx_ev_bytes;
  output wire [BD_MTX_EV_BINS_W-1:0] bd_mtx_ev_bins;
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_err;
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_oversize;
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_drop;
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_abort;
  output wire [BD_MTX_PAID_W-1:0] bd_mtx_ev_debt_paid;
  output wire [BD_MTX_FILLER_W-1:0] bd_mtx_ev_filler;
  output wire bd_mtx_ev_ts_lost;

  // Words in the later stages, for admission
  wire                                       bd_mtx_merge_valid_s3;
  wire [                   BD_MTX_OFF_W-1:0] bd_mtx_merge_count_s3;
  wire [               BD_MTX_FIFO_AW+1-1:0] bd_mtx_fifo_fill;
  wire                                       bd_mtx_fifo_req;
  wire                                       bd_mtx_slot_debt;

  // Input stage, CRC and word counts
  wire                                       bd_mtx_group_valid_s2;
  wire [                  BD_MTX_DATA_W-1:0] bd_mtx_group_data_s2;
  wire [                    BD_MTX_SEGS-1:0] bd_mtx_group_first_s2;
  wire [     BD_MTX_SEGS*BD_MTX_START_W-1:0] bd_mtx_group_start_s2;
  wire [                    BD_MTX_SEGS-1:0] bd_mtx_group_mark_s2;
  wire [       BD_MTX_SEGS*BD_MTX_CNT_W-1:0] bd_mtx_group_nd_s2;
  wire [                    BD_MTX_SEGS-1:0] bd_mtx_group_end_s2;
  wire [      BD_MTX_SEGS*BD_MTX_TYPE_W-1:0] bd_mtx_group_type_s2;
  wire [       BD_MTX_SEGS*BD_MTX_OFF_W-1:0] bd_mtx_group_off_s2;
  wire [                   BD_MTX_OFF_W-1:0] bd_mtx_group_total_s2;
  wire [                   BD_MTX_FIXES-1:0] bd_mtx_group_fix_valid_s2;
  wire [  BD_MTX_FIXES*BD_MTX_SEG_IDX_W-1:0] bd_mtx_group_fix_seg_s2;
  wire [  BD_MTX_FIXES*BD_MTX_FIX_SEL_W-1:0] bd_mtx_group_fix_sel_s2;
  wire [      BD_MTX_FIXES*BD_MTX_OFF_W-1:0] bd_mtx_group_fix_word_s2;
  wire [ BD_MTX_FIXES*BD_MTX_FIX_BYTE_W-1:0] bd_mtx_group_fix_byte_s2;
  wire [                   BD_MTX_FIXES-1:0] bd_mtx_group_tag_push;
  wire [BD_MTX_FIXES*BD_MTX_TAG_ENTRY_W-1:0] bd_mtx_group_tag;
  wire [       BD_MTX_SEGS*BD_MTX_FCS_W-1:0] bd_mtx_crc_state;

  bd_mtx_head u_head (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tx_valid                 (tx_valid),
      .tx_data                  (tx_data),
      .tx_sop                   (tx_sop),
      .tx_eop                   (tx_eop),
      .tx_err                   (tx_err),
      .tx_empty                 (tx_empty),
      .tx_class                 (tx_class),
      .tx_ts_req                (tx_ts_req),
      .tx_ts_tag                (tx_ts_tag),
      .bd_llr_seq               (bd_llr_seq),
      .bd_llr_replay            (bd_llr_replay),
      .bd_llr_tx_link           (bd_llr_tx_link),
      .link_up                  (link_up),
      .bd_cdc_remote_fault      (bd_cdc_remote_fault),
      .bd_llr_abort             (bd_llr_abort),
      .bd_llr_purge             (bd_llr_purge),
      .bd_pcs_slot_req          (bd_pcs_slot_req),
      .bd_pcs_slot_notice       (bd_pcs_slot_notice),
      .bd_mtx_slot_debt         (bd_mtx_slot_debt),
      .bd_mtx_merge_valid_s3    (bd_mtx_merge_valid_s3),
      .bd_mtx_merge_count_s3    (bd_mtx_merge_count_s3),
      .bd_mtx_fifo_fill         (bd_mtx_fifo_fill),
      .bd_mtx_fifo_req          (bd_mtx_fifo_req),
      .bd_lane_mk_debt          (bd_lane_mk_debt),
      .bd_pcs_msg_wait          (bd_pcs_msg_wait),
      .tx_ready                 (tx_ready),
      .bd_mtx_tx_empty          (bd_mtx_tx_empty),
      .bd_mtx_slot_owed         (bd_mtx_slot_owed),
      .bd_mtx_group_valid_s2    (bd_mtx_group_valid_s2),
      .bd_mtx_group_data_s2     (bd_mtx_group_data_s2),
      .bd_mtx_group_first_s2    (bd_mtx_group_first_s2),
      .bd_mtx_group_start_s2    (bd_mtx_group_start_s2),
      .bd_mtx_group_mark_s2     (bd_mtx_group_mark_s2),
      .bd_mtx_group_nd_s2       (bd_mtx_group_nd_s2),
      .bd_mtx_group_end_s2      (bd_mtx_group_end_s2),
      .bd_mtx_group_type_s2     (bd_mtx_group_type_s2),
      .bd_mtx_group_off_s2      (bd_mtx_group_off_s2),
      .bd_mtx_group_total_s2    (bd_mtx_group_total_s2),
      .bd_mtx_group_fix_valid_s2(bd_mtx_group_fix_valid_s2),
      .bd_mtx_group_fix_seg_s2  (bd_mtx_group_fix_seg_s2),
      .bd_mtx_group_fix_sel_s2  (bd_mtx_group_fix_sel_s2),
      .bd_mtx_group_fix_word_s2 (bd_mtx_group_fix_word_s2),
      .bd_mtx_group_fix_byte_s2 (bd_mtx_group_fix_byte_s2),
      .bd_mtx_group_tag_push    (bd_mtx_group_tag_push),
      .bd_mtx_group_tag         (bd_mtx_group_tag),
      .bd_mtx_ev_frames         (bd_mtx_ev_frames),
      .bd_mtx_ev_bytes          (bd_mtx_ev_bytes),
      .bd_mtx_ev_err            (bd_mtx_ev_err),
      .bd_mtx_ev_oversize       (bd_mtx_ev_oversize),
      .bd_mtx_ev_drop           (bd_mtx_ev_drop),
      .bd_mtx_ev_abort          (bd_mtx_ev_abort),
      .bd_mtx_ev_bins           (bd_mtx_ev_bins),
      .bd_mtx_ev_debt_paid      (bd_mtx_ev_debt_paid),
      .bd_mtx_crc_state         (bd_mtx_crc_state)
  );

  // Word placement, a third of the list in each block
  localparam integer PLACE_W = BD_MTX_IW * BD_MTX_LIST_MAX / 3;

  wire [BD_MTX_IW*BD_MTX_LIST_MAX-1:0] bd_mtx_merge_word_s3;

  bd_mtx_place_low u_place_low (
      .clk                  (clk),
      .bd_mtx_group_data_s2 (bd_mtx_group_data_s2),
      .bd_mtx_group_first_s2(bd_mtx_group_first_s2),
      .bd_mtx_group_start_s2(bd_mtx_group_start_s2),
      .bd_mtx_group_mark_s2 (bd_mtx_group_mark_s2),
      .bd_mtx_group_nd_s2   (bd_mtx_group_nd_s2),
      .bd_mtx_group_end_s2  (bd_mtx_group_end_s2),
      .bd_mtx_group_type_s2 (bd_mtx_group_type_s2),
      .bd_mtx_group_off_s2  (bd_mtx_group_off_s2),
      .bd_mtx_group_total_s2(bd_mtx_group_total_s2),
      .bd_mtx_place_word_s3 (bd_mtx_merge_word_s3[PLACE_W*0+:PLACE_W])
  );

  bd_mtx_place_mid u_place_mid (
      .clk                  (clk),
      .bd_mtx_group_data_s2 (bd_mtx_group_data_s2),
      .bd_mtx_group_first_s2(bd_mtx_group_first_s2),
      .bd_mtx_group_start_s2(bd_mtx_group_start_s2),
      .bd_mtx_group_mark_s2 (bd_mtx_group_mark_s2),
      .bd_mtx_group_nd_s2   (bd_mtx_group_nd_s2),
      .bd_mtx_group_end_s2  (bd_mtx_group_end_s2),
      .bd_mtx_group_type_s2 (bd_mtx_group_type_s2),
      .bd_mtx_group_off_s2  (bd_mtx_group_off_s2),
      .bd_mtx_group_total_s2(bd_mtx_group_total_s2),
      .bd_mtx_place_word_s3 (bd_mtx_merge_word_s3[PLACE_W*1+:PLACE_W])
  );

  bd_mtx_place_high u_place_high (
      .clk                  (clk),
      .bd_mtx_group_data_s2 (bd_mtx_group_data_s2),
      .bd_mtx_group_first_s2(bd_mtx_group_first_s2),
      .bd_mtx_group_start_s2(bd_mtx_group_start_s2),
      .bd_mtx_group_mark_s2 (bd_mtx_group_mark_s2),
      .bd_mtx_group_nd_s2   (bd_mtx_group_nd_s2),
      .bd_mtx_group_end_s2  (bd_mtx_group_end_s2),
      .bd_mtx_group_type_s2 (bd_mtx_group_type_s2),
      .bd_mtx_group_off_s2  (bd_mtx_group_off_s2),
      .bd_mtx_group_total_s2(bd_mtx_group_total_s2),
      .bd_mtx_place_word_s3 (bd_mtx_merge_word_s3[PLACE_W*2+:PLACE_W])
  );

  // List size and fix-up words
  wire [             BD_MTX_FIXES-1:0] bd_mtx_merge_fix_valid_s3;
  wire [BD_MTX_FIXES*BD_MTX_OFF_W-1:0] bd_mtx_merge_fix_word_s3;

  bd_mtx_merge u_merge (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bd_mtx_group_valid_s2    (bd_mtx_group_valid_s2),
      .bd_mtx_group_off_s2      (bd_mtx_group_off_s2),
      .bd_mtx_group_total_s2    (bd_mtx_group_total_s2),
      .bd_mtx_group_fix_valid_s2(bd_mtx_group_fix_valid_s2),
      .bd_mtx_group_fix_seg_s2  (bd_mtx_group_fix_seg_s2),
      .bd_mtx_group_fix_word_s2 (bd_mtx_group_fix_word_s2),
      .bd_mtx_merge_valid_s3    (bd_mtx_merge_valid_s3),
      .bd_mtx_merge_count_s3    (bd_mtx_merge_count_s3),
      .bd_mtx_merge_fix_valid_s3(bd_mtx_merge_fix_valid_s3),
      .bd_mtx_merge_fix_word_s3 (bd_mtx_merge_fix_word_s3)
  );

  // FCS of the frame ends
  wire [BD_MTX_FIXES*2*BD_WORD_W-1:0] bd_mtx_fcs_wide_s3;

  bd_mtx_fcs u_fcs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bd_mtx_group_fix_seg_s2 (bd_mtx_group_fix_seg_s2),
      .bd_mtx_group_fix_sel_s2 (bd_mtx_group_fix_sel_s2),
      .bd_mtx_group_fix_byte_s2(bd_mtx_group_fix_byte_s2),
      .bd_mtx_crc_state        (bd_mtx_crc_state),
      .bd_mtx_fcs_wide_s3      (bd_mtx_fcs_wide_s3)
  );

  // Word buffer and beats
  bd_mtx_fifo u_fifo (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bd_mtx_merge_valid_s3    (bd_mtx_merge_valid_s3),
      .bd_mtx_merge_word_s3     (bd_mtx_merge_word_s3),
      .bd_mtx_merge_count_s3    (bd_mtx_merge_count_s3),
      .bd_mtx_merge_fix_valid_s3(bd_mtx_merge_fix_valid_s3),
      .bd_mtx_merge_fix_word_s3 (bd_mtx_merge_fix_word_s3),
      .bd_mtx_fcs_wide_s3       (bd_mtx_fcs_wide_s3),
      .bd_pcs_req               (bd_pcs_req),
      .bd_pcs_slot_req          (bd_pcs_slot_req),
      .bd_llr_purge             (bd_llr_purge),
      .bd_llr_ack               (bd_llr_ack),
      .bd_llr_ack_valid         (bd_llr_ack_valid),
      .bd_mtx_fifo_fill         (bd_mtx_fifo_fill),
      .bd_mtx_fifo_req          (bd_mtx_fifo_req),
      .bd_mtx_beat_valid        (bd_mtx_beat_valid),
      .bd_mtx_beat              (bd_mtx_beat),
      .bd_mtx_beat_ctrl         (bd_mtx_beat_ctrl),
      .bd_mtx_beat_mark         (bd_mtx_beat_mark),
      .bd_mtx_slot_debt         (bd_mtx_slot_debt),
      .bd_mtx_ev_filler         (bd_mtx_ev_filler)
  );

  // Time stamps
  bd_mtx_ts u_ts (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bd_mtx_group_tag_push(bd_mtx_group_tag_push),
      .bd_mtx_group_tag     (bd_mtx_group_tag),
      .bd_fenc_ts_fire      (bd_fenc_ts_fire),
      .time_now             (time_now),
      .txts_valid           (txts_valid),
      .txts_tag             (txts_tag),
      .txts_time            (txts_time),
      .txts_replay          (txts_replay),
      .bd_mtx_ev_ts_lost    (bd_mtx_ev_ts_lost)
  );

endmodule
