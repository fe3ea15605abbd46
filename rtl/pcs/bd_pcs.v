// PCS block coding

module bd_pcs (
    clk_core,
    rst_core_n,
    clk_rx,
    rst_rx_n,
    bd_lane_req,
    bd_lane_req_reseed,
    bd_mtx_beat,
    bd_mtx_beat_ctrl,
    bd_mtx_beat_mark,
    msg_valid,
    msg_data,
    msg_urgent,
    msg_nack,
    msg_ack,
    bd_mtx_slot_owed,
    bd_cdc_local_fault,
    bd_cdc_remote_fault,
    cfg_fault_en,
    bd_pcs_req,
    bd_pcs_slot_req,
    bd_pcs_slot_notice,
    bd_pcs_msg_ready,
    bd_pcs_msg_wait,
    bd_pcs_tx_beat,
    bd_pcs_tx_beat_mark,
    bd_pcs_ev_msg_sent,
    bd_pcs_ev_cut,
    bd_fcor_beat,
    bd_fcor_beat_valid,
    bd_fcor_beat_poison,
    bd_fcor_beat_first,
    bd_fcor_beat_reseed,
    bd_fcor_beat_byp,
    bd_fcor_beat_age,
    bd_fcor_byp_valid,
    bd_fcor_byp_bad,
    bd_fsyn_raw_sym,
    bd_fsyn_raw_valid,
    bd_fsyn_raw_cw_start,
    bd_fsyn_raw_cw_off,
    bd_lane_rx_cw_marker,
    bd_lane_rx_align,
    bd_lane_rx_stamp_shift,
    bd_pcs_rx_words,
    bd_pcs_rx_ctrl,
    bd_pcs_rx_poison,
    bd_pcs_rx_valid,
    bd_pcs_rx_first,
    bd_pcs_rx_byp,
    bd_pcs_rx_idle,
    bd_pcs_rx_age,
    bd_pcs_rx_local_fault,
    bd_pcs_rx_remote_fault,
    bd_pcs_snoop_valid,
    bd_pcs_snoop_msg,
    bd_pcs_ev_bad_block,
    bd_pcs_ev_msg_drop
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  `include "bd_mrx.vh"
  `include "bd_pcs.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_core;
  input wire rst_core_n;
  input wire clk_rx;
  input wire rst_rx_n;
  input wire bd_lane_req;
  input wire bd_lane_req_reseed;
  input wire [BD_WORDS_W-1:0] bd_mtx_beat;
  input wire [BD_WORDS_PER_BEAT-1:0] bd_mtx_beat_ctrl;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_mtx_beat_mark;
  input wire msg_valid;
  input wire [BD_MSG_W-1:0] msg_data;
  input wire msg_urgent;
  input wire msg_nack;
  input wire [BD_SEQ_W-1:0] msg_ack;
  input wire bd_mtx_slot_owed;
  input wire bd_cdc_local_fault;
  input wire bd_cdc_remote_fault;
  input wire cfg_fault_en;
  output wire bd_pcs_req;
  output wire bd_pcs_slot_req;
  output wire bd_pcs_slot_notice;
  output wire bd_pcs_msg_ready;
  output wire bd_pcs_msg_wait;
  output wire [BD_BEAT_W-1:0] bd_pcs_tx_beat;
  output wire [BD_BLOCKS_PER_BEAT-1:0] bd_pcs_tx_beat_mark;
  output wire [BD_PCS_PLACED_W-1:0] bd_pcs_ev_msg_sent;
  output wire bd_pcs_ev_cut;
  input wire [BD_BEAT_W-1:0] bd_fcor_beat;
  input wire bd_fcor_beat_valid;
  input wire bd_fcor_beat_poison;
  input wire bd_fcor_beat_first;
  input wire bd_fcor_beat_reseed;
  input wire bd_fcor_beat_byp;
  input wire [BD_BLOCKS_PER_BEAT * BD_MRX_AGE_W-1:0] bd_fcor_beat_age;
  input wire bd_fcor_byp_valid;
  input wire bd_fcor_byp_bad;
  input wire [BD_LINE_W-1:0] bd_fsyn_raw_sym;
  input wire bd_fsyn_raw_valid;
  input wire bd_fsyn_raw_cw_start;
  input wire [BD_LANE_CW_OFF_W-1:0] bd_fsyn_raw_cw_off;
  input wire bd_lane_rx_cw_marker;
  input wire bd_lane_rx_align;
  input wire [BD_LANES * BD_LANE_STAMP_W-1:0] bd_lane_rx_stamp_shift;
  output wire [BD_WORDS_W-1:0] bd_pcs_rx_words;
  output wire [BD_WORDS_PER_BEAT-1:0] bd_pcs_rx_ctrl;
  output wire [BD_BLOCKS_PER_BEAT-1:0] bd_pcs_rx_poison;
  output wire bd_pcs_rx_valid;
  output wire bd_pcs_rx_first;
  output wire bd_pcs_rx_byp;
  output wire bd_pcs_rx_idle;
  output wire [BD_BLOCKS_PER_BEAT * BD_MRX_AGE_W-1:0] bd_pcs_rx_age;
  output wire bd_pcs_rx_local_fault;
  output wire bd_pcs_rx_remote_fault;
  output wire bd_pcs_snoop_valid;
  output wire [BD_MSG_W-1:0] bd_pcs_snoop_msg;
  output wire [BD_RXCNT_INVALID_BLOCK_INC_W-1:0] bd_pcs_ev_bad_block;
  output wire [BD_RXCNT_MSG_DROP_INC_W-1:0] bd_pcs_ev_msg_drop;

  // Transmit on the core clock
  bd_pcs_tx u_tx (
      .clk                (clk_core),
      .rst_n              (rst_core_n),
      .bd_lane_req        (bd_lane_req),
      .bd_lane_req_reseed (bd_lane_req_reseed),
      .bd_mtx_beat        (bd_mtx_beat),
      .bd_mtx_beat_ctrl   (bd_mtx_beat_ctrl),
      .bd_mtx_beat_mark   (bd_mtx_beat_mark),
      .msg_valid          (msg_valid),
      .msg_data           (msg_data),
      .msg_urgent         (msg_urgent),
      .msg_nack           (msg_nack),
      .msg_ack            (msg_ack),
      .bd_mtx_slot_owed   (bd_mtx_slot_owed),
      .bd_cdc_local_fault (bd_cdc_local_fault),
      .bd_cdc_remote_fault(bd_cdc_remote_fault),
      .cfg_fault_en       (cfg_fault_en),
      .bd_pcs_req         (bd_pcs_req),
      .bd_pcs_slot_req    (bd_pcs_slot_req),
      .bd_pcs_slot_notice (bd_pcs_slot_notice),
      .bd_pcs_msg_ready   (bd_pcs_msg_ready),
      .bd_pcs_msg_wait    (bd_pcs_msg_wait),
      .bd_pcs_tx_beat     (bd_pcs_tx_beat),
      .bd_pcs_tx_beat_mark(bd_pcs_tx_beat_mark),
      .bd_pcs_ev_msg_sent (bd_pcs_ev_msg_sent),
      .bd_pcs_ev_cut      (bd_pcs_ev_cut)
  );

  // Receive on the recovered clock
  bd_pcs_rx u_rx (
      .clk                   (clk_rx),
      .rst_n                 (rst_rx_n),
      .bd_fcor_beat          (bd_fcor_beat),
      .bd_fcor_beat_valid    (bd_fcor_beat_valid),
      .bd_fcor_beat_poison   (bd_fcor_beat_poison),
      .bd_fcor_beat_first    (bd_fcor_beat_first),
      .bd_fcor_beat_reseed   (bd_fcor_beat_reseed),
      .bd_fcor_beat_byp      (bd_fcor_beat_byp),
      .bd_fcor_beat_age      (bd_fcor_beat_age),
      .bd_fcor_byp_valid     (bd_fcor_byp_valid),
      .bd_fcor_byp_bad       (bd_fcor_byp_bad),
      .bd_lane_rx_align      (bd_lane_rx_align),
      .bd_pcs_rx_words       (bd_pcs_rx_words),
      .bd_pcs_rx_ctrl        (bd_pcs_rx_ctrl),
      .bd_pcs_rx_poison      (bd_pcs_rx_poison),
      .bd_pcs_rx_valid       (bd_pcs_rx_valid),
      .bd_pcs_rx_first       (bd_pcs_rx_first),
      .bd_pcs_rx_byp         (bd_pcs_rx_byp),
      .bd_pcs_rx_idle        (bd_pcs_rx_idle),
      .bd_pcs_rx_age         (bd_pcs_rx_age),
      .bd_pcs_rx_local_fault (bd_pcs_rx_local_fault),
      .bd_pcs_rx_remote_fault(bd_pcs_rx_remote_fault),
      .bd_pcs_ev_bad_block   (bd_pcs_ev_bad_block),
      .bd_pcs_ev_msg_drop    (bd_pcs_ev_msg_drop)
  );

  // Snoop NACKs on the raw line
  bd_pcs_snoop u_snoop (
      .clk                   (clk_rx),
      .rst_n                 (rst_rx_n),
      .bd_fsyn_raw_sym       (bd_fsyn_raw_sym),
      .bd_fsyn_raw_valid     (bd_fsyn_raw_valid),
      .bd_fsyn_raw_cw_start  (bd_fsyn_raw_cw_start),
      .bd_fsyn_raw_cw_off    (bd_fsyn_raw_cw_off),
      .bd_lane_rx_cw_marker  (bd_lane_rx_cw_marker),
      .bd_lane_rx_align      (bd_lane_rx_align),
      .bd_lane_rx_stamp_shift(bd_lane_rx_stamp_shift),
      .bd_pcs_snoop_valid    (bd_pcs_snoop_valid),
      .bd_pcs_snoop_msg      (bd_pcs_snoop_msg)
  );

endmodule
