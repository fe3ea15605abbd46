// MAC transmit input stage, CRC and word counts

module bd_mtx_head (
    clk,
    rst_n,
    tx_valid,
    tx_data,
    tx_sop,
    tx_eop,
    tx_err,
    tx_empty,
    tx_class,
    tx_ts_req,
    tx_ts_tag,
    bd_llr_seq,
    bd_llr_replay,
    bd_llr_tx_link,
    link_up,
    bd_cdc_remote_fault,
    bd_llr_abort,
    bd_llr_purge,
    bd_pcs_slot_req,
    bd_pcs_slot_notice,
    bd_mtx_slot_debt,
    bd_mtx_merge_valid_s3,
    bd_mtx_merge_count_s3,
    bd_mtx_fifo_fill,
    bd_mtx_fifo_req,
    bd_lane_mk_debt,
    bd_pcs_msg_wait,
    tx_ready,
    bd_mtx_tx_empty,
    bd_mtx_slot_owed,
    bd_mtx_group_valid_s2,
    bd_mtx_group_data_s2,
    bd_mtx_group_first_s2,
    bd_mtx_group_start_s2,
    bd_mtx_group_mark_s2,
    bd_mtx_group_nd_s2,
    bd_mtx_group_end_s2,
    bd_mtx_group_type_s2,
    bd_mtx_group_off_s2,
    bd_mtx_group_total_s2,
    bd_mtx_group_fix_valid_s2,
    bd_mtx_group_fix_seg_s2,
    bd_mtx_group_fix_sel_s2,
    bd_mtx_group_fix_word_s2,
    bd_mtx_group_fix_byte_s2,
    bd_mtx_group_tag_push,
    bd_mtx_group_tag,
    bd_mtx_ev_frames,
    bd_mtx_ev_bytes,
    bd_mtx_ev_err,
    bd_mtx_ev_oversize,
    bd_mtx_ev_drop,
    bd_mtx_ev_abort,
    bd_mtx_ev_bins,
    bd_mtx_ev_debt_paid,
    bd_mtx_crc_state
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEGS = BD_MTX_SEGS;

  input wire clk;
  input wire rst_n;

  // client bus and retry fields
  input wire tx_valid;
  input wire [BD_MTX_DATA_W-1:0] tx_data;
  input wire [SEGS-1:0] tx_sop;
  input wire [SEGS-1:0] tx_eop;
  input wire [SEGS-1:0] tx_err;
  input wire [BD_MTX_EMPTY_W-1:0] tx_empty;
  input wire [BD_MTX_CLASSES_W-1:0] tx_class;
  input wire [SEGS-1:0] tx_ts_req;
  input wire [BD_MTX_TAGS_W-1:0] tx_ts_tag;
  input wire [BD_MTX_SEQS_W-1:0] bd_llr_seq;
  input wire [BD_MTX_REPLAYS_W-1:0] bd_llr_replay;
  input wire bd_llr_tx_link;

  // link state and requests
  input wire link_up;
  input wire bd_cdc_remote_fault;
  input wire bd_llr_abort;
  input wire bd_llr_purge;

  // slot request, its notice and the slot beat just formed
  input wire bd_pcs_slot_req;
  input wire bd_pcs_slot_notice;
  input wire bd_mtx_slot_debt;

  // words in the later stages
  input wire bd_mtx_merge_valid_s3;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_merge_count_s3;
  input wire [BD_MTX_FIFO_AW:0] bd_mtx_fifo_fill;
  input wire bd_mtx_fifo_req;

  // marker debt and messages waiting for IDLE words
  input wire bd_lane_mk_debt;
  input wire bd_pcs_msg_wait;

  // client ready, empty flag and credit slot hold
  output wire tx_ready;
  output wire bd_mtx_tx_empty;
  output wire bd_mtx_slot_owed;

  // segment descriptors and list offsets
  output wire bd_mtx_group_valid_s2;
  output wire [BD_MTX_DATA_W-1:0] bd_mtx_group_data_s2;
  output wire [SEGS-1:0] bd_mtx_group_first_s2;
  output wire [SEGS*BD_MTX_START_W-1:0] bd_mtx_group_start_s2;
  output wire [SEGS-1:0] bd_mtx_group_mark_s2;
  output wire [SEGS*BD_MTX_CNT_W-1:0] bd_mtx_group_nd_s2;
  output wire [SEGS-1:0] bd_mtx_group_end_s2;
  output wire [SEGS*BD_MTX_TYPE_W-1:0] bd_mtx_group_type_s2;
  output wire [SEGS*BD_MTX_OFF_W-1:0] bd_mtx_group_off_s2;
  output wire [BD_MTX_OFF_W-1:0] bd_mtx_group_total_s2;
  output wire [BD_MTX_FIXES-1:0] bd_mtx_group_fix_valid_s2;
  output wire [BD_MTX_FIXES*BD_MTX_SEG_IDX_W-1:0] bd_mtx_group_fix_seg_s2;
  output wire [BD_MTX_FIXES*BD_MTX_FIX_SEL_W-1:0] bd_mtx_group_fix_sel_s2;
  output wire [BD_MTX_FIXES*BD_MTX_OFF_W-1:0] bd_mtx_group_fix_word_s2;
  output wire [BD_MTX_FIXES*BD_MTX_FIX_BYTE_W-1:0] bd_mtx_group_fix_byte_s2;
  output wire [BD_MTX_FIXES-1:0] bd_mtx_group_tag_push;
  output wire [BD_MTX_FIXES*BD_MTX_TAG_ENTRY_W-1:0] bd_mtx_group_tag;

  // statistics events
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_frames;
  output wire [BD_MTX_EV_BYTES_W-1:0] bd_mtx_ev_bytes;
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_err;
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_oversize;
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_drop;
  output wire [BD_MTX_EV_W-1:0] bd_mtx_ev_abort;
  output wire [BD_MTX_EV_BINS_W-1:0] bd_mtx_ev_bins;
  output wire [BD_MTX_PAID_W-1:0] bd_mtx_ev_debt_paid;

  // CRC state at segment ends, alongside the grouped beat
  output wire [SEGS*BD_MTX_FCS_W-1:0] bd_mtx_crc_state;

  // Beat from the input stage
  wire bd_mtx_in_valid_s1;
  wire [BD_MTX_DATA_W-1:0] bd_mtx_in_data_s1;
  wire [SEGS-1:0] bd_mtx_in_use_s1;
  wire [SEGS-1:0] bd_mtx_in_sop_s1;
  wire [SEGS-1:0] bd_mtx_in_end_s1;
  wire [SEGS*BD_MTX_KIND_W-1:0] bd_mtx_in_kind_s1;
  wire [SEGS*BD_MTX_BYTES_W-1:0] bd_mtx_in_bytes_s1;
  wire [SEGS-1:0] bd_mtx_in_short_s1;
  wire [SEGS*BD_MTX_K_W-1:0] bd_mtx_in_k_s1;
  wire [BD_MTX_LENS_W-1:0] bd_mtx_in_len_s1;
  wire [BD_MTX_CLASSES_W-1:0] bd_mtx_in_class_s1;
  wire [BD_MTX_SEQS_W-1:0] bd_mtx_in_seq_s1;
  wire [BD_MTX_REPLAYS_W-1:0] bd_mtx_in_replay_s1;
  wire [SEGS-1:0] bd_mtx_in_ts_s1;
  wire [BD_MTX_TAGS_W-1:0] bd_mtx_in_tag_s1;
  wire [SEGS-1:0] bd_mtx_in_ev_err_s1;
  wire [SEGS-1:0] bd_mtx_in_ev_over_s1;
  wire [SEGS-1:0] bd_mtx_in_ev_drop_s1;
  wire [SEGS-1:0] bd_mtx_in_ev_abort_s1;
  wire [BD_MTX_DATA_W-1:0] bd_mtx_in_crc_data_s1;

  // Input stage and admission
  bd_mtx_admit u_admit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tx_valid             (tx_valid),
      .tx_ready             (tx_ready),
      .tx_data              (tx_data),
      .tx_sop               (tx_sop),
      .tx_eop               (tx_eop),
      .tx_err               (tx_err),
      .tx_empty             (tx_empty),
      .tx_class             (tx_class),
      .tx_ts_req            (tx_ts_req),
      .tx_ts_tag            (tx_ts_tag),
      .bd_llr_seq           (bd_llr_seq),
      .bd_llr_replay        (bd_llr_replay),
      .bd_llr_tx_link       (bd_llr_tx_link),
      .link_up              (link_up),
      .bd_cdc_remote_fault  (bd_cdc_remote_fault),
      .bd_llr_abort         (bd_llr_abort),
      .bd_llr_purge         (bd_llr_purge),
      .bd_pcs_slot_req      (bd_pcs_slot_req),
      .bd_pcs_slot_notice   (bd_pcs_slot_notice),
      .bd_mtx_slot_debt     (bd_mtx_slot_debt),
      .bd_mtx_group_valid_s2(bd_mtx_group_valid_s2),
      .bd_mtx_group_total_s2(bd_mtx_group_total_s2),
      .bd_mtx_merge_valid_s3(bd_mtx_merge_valid_s3),
      .bd_mtx_merge_count_s3(bd_mtx_merge_count_s3),
      .bd_mtx_fifo_fill     (bd_mtx_fifo_fill),
      .bd_mtx_fifo_req      (bd_mtx_fifo_req),
      .bd_mtx_in_valid_s1   (bd_mtx_in_valid_s1),
      .bd_mtx_in_data_s1    (bd_mtx_in_data_s1),
      .bd_mtx_in_use_s1     (bd_mtx_in_use_s1),
      .bd_mtx_in_sop_s1     (bd_mtx_in_sop_s1),
      .bd_mtx_in_end_s1     (bd_mtx_in_end_s1),
      .bd_mtx_in_kind_s1    (bd_mtx_in_kind_s1),
      .bd_mtx_in_bytes_s1   (bd_mtx_in_bytes_s1),
      .bd_mtx_in_short_s1   (bd_mtx_in_short_s1),
      .bd_mtx_in_k_s1       (bd_mtx_in_k_s1),
      .bd_mtx_in_len_s1     (bd_mtx_in_len_s1),
      .bd_mtx_in_class_s1   (bd_mtx_in_class_s1),
      .bd_mtx_in_seq_s1     (bd_mtx_in_seq_s1),
      .bd_mtx_in_replay_s1  (bd_mtx_in_replay_s1),
      .bd_mtx_in_ts_s1      (bd_mtx_in_ts_s1),
      .bd_mtx_in_tag_s1     (bd_mtx_in_tag_s1),
      .bd_mtx_in_ev_err_s1  (bd_mtx_in_ev_err_s1),
      .bd_mtx_in_ev_over_s1 (bd_mtx_in_ev_over_s1),
      .bd_mtx_in_ev_drop_s1 (bd_mtx_in_ev_drop_s1),
      .bd_mtx_in_ev_abort_s1(bd_mtx_in_ev_abort_s1),
      .bd_mtx_in_crc_data_s1(bd_mtx_in_crc_data_s1),
      .bd_mtx_tx_empty      (bd_mtx_tx_empty)
  );

  // CRC state at segment ends
  bd_mtx_crc u_crc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bd_mtx_in_valid_s1   (bd_mtx_in_valid_s1),
      .bd_mtx_in_sop_s1     (bd_mtx_in_sop_s1),
      .bd_mtx_in_crc_data_s1(bd_mtx_in_crc_data_s1),
      .bd_mtx_crc_state     (bd_mtx_crc_state)
  );

  // Word counts and offsets
  bd_mtx_group u_group (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bd_mtx_in_valid_s1       (bd_mtx_in_valid_s1),
      .bd_mtx_in_data_s1        (bd_mtx_in_data_s1),
      .bd_mtx_in_use_s1         (bd_mtx_in_use_s1),
      .bd_mtx_in_sop_s1         (bd_mtx_in_sop_s1),
      .bd_mtx_in_end_s1         (bd_mtx_in_end_s1),
      .bd_mtx_in_kind_s1        (bd_mtx_in_kind_s1),
      .bd_mtx_in_bytes_s1       (bd_mtx_in_bytes_s1),
      .bd_mtx_in_short_s1       (bd_mtx_in_short_s1),
      .bd_mtx_in_k_s1           (bd_mtx_in_k_s1),
      .bd_mtx_in_len_s1         (bd_mtx_in_len_s1),
      .bd_mtx_in_class_s1       (bd_mtx_in_class_s1),
      .bd_mtx_in_seq_s1         (bd_mtx_in_seq_s1),
      .bd_mtx_in_replay_s1      (bd_mtx_in_replay_s1),
      .bd_mtx_in_ts_s1          (bd_mtx_in_ts_s1),
      .bd_mtx_in_tag_s1         (bd_mtx_in_tag_s1),
      .bd_mtx_in_ev_err_s1      (bd_mtx_in_ev_err_s1),
      .bd_mtx_in_ev_over_s1     (bd_mtx_in_ev_over_s1),
      .bd_mtx_in_ev_drop_s1     (bd_mtx_in_ev_drop_s1),
      .bd_mtx_in_ev_abort_s1    (bd_mtx_in_ev_abort_s1),
      .bd_lane_mk_debt          (bd_lane_mk_debt),
      .bd_pcs_slot_req          (bd_pcs_slot_req),
      .bd_pcs_msg_wait          (bd_pcs_msg_wait),
      .bd_mtx_fifo_fill         (bd_mtx_fifo_fill),
      .bd_mtx_fifo_req          (bd_mtx_fifo_req),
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
      .bd_mtx_ev_debt_paid      (bd_mtx_ev_debt_paid)
  );

endmodule
