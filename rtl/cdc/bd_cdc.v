// Clock crossing

module bd_cdc (
    clk_rx,
    rst_rx_n,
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
    bd_fcor_uncorr,
    bd_fcor_byp_valid,
    bd_fcor_byp_bad,
    rx_status,
    rx_events,
    bd_cdc_cfg_rx,
    clk_core,
    rst_core_n,
    cfg_rx_core,
    bd_cdc_words,
    bd_cdc_ctrl,
    bd_cdc_poison,
    bd_cdc_valid,
    bd_cdc_first,
    bd_cdc_byp,
    bd_cdc_age,
    bd_cdc_verdict_valid,
    bd_cdc_verdict_bad,
    bd_cdc_nack_valid,
    bd_cdc_nack_msg,
    bd_cdc_uncorr,
    bd_cdc_status,
    bd_cdc_local_fault,
    bd_cdc_remote_fault,
    bd_cdc_link_up,
    bd_cdc_rxcnt,
    bd_cdc_rxcnt_fresh,
    bd_cdc_ovf,
    bd_cdc_unf,
    bd_cdc_msg_ovf,
    bd_cdc_ev_delete,
    bd_cdc_ev_insert
);

  parameter integer CNT_N = 4;
  parameter integer CNT_EV_W = 8;
  parameter integer CFG_W = 8;
  parameter [CFG_W-1:0] CFG_RESET = {CFG_W{1'b0}};

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_cdc.vh"
  `include "bd_mrx.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Status word of the port, and the bits that cross together in it: the lane map and skew
  parameter integer STAT_W = BD_LANE_STATUS_LOCK_W + BD_LANE_STATUS_ALIGN_W + BD_LANE_MAP_MAP_W +
      BD_LANE_STATUS_SKEW_W + BD_LANE_STATUS_SKEW_ERR_W + BD_LANE_STATUS_PRBS_LOCK_W +
      BD_LINK_STATUS_DEG_ALARM_W;
  parameter integer HOLD_LSB = BD_LANE_STATUS_LOCK_W + BD_LANE_STATUS_ALIGN_W;
  parameter integer HOLD_W = BD_LANE_MAP_MAP_W + BD_LANE_STATUS_SKEW_W;

  localparam integer AGE_W = BD_BLOCKS_PER_BEAT * BD_MRX_AGE_W;

  // receive domain
  input wire clk_rx;
  input wire rst_rx_n;
  input wire [BD_WORDS_W-1:0] bd_pcs_rx_words;
  input wire [BD_WORDS_PER_BEAT-1:0] bd_pcs_rx_ctrl;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_pcs_rx_poison;
  input wire bd_pcs_rx_valid;
  input wire bd_pcs_rx_first;
  input wire bd_pcs_rx_byp;
  input wire bd_pcs_rx_idle;
  input wire [AGE_W-1:0] bd_pcs_rx_age;
  input wire bd_pcs_rx_local_fault;
  input wire bd_pcs_rx_remote_fault;
  input wire bd_pcs_snoop_valid;
  input wire [BD_MSG_W-1:0] bd_pcs_snoop_msg;
  input wire bd_fcor_uncorr;
  input wire bd_fcor_byp_valid;
  input wire bd_fcor_byp_bad;
  input wire [STAT_W-1:0] rx_status;
  input wire [CNT_N*CNT_EV_W-1:0] rx_events;
  output wire [CFG_W-1:0] bd_cdc_cfg_rx;

  // core domain
  input wire clk_core;
  input wire rst_core_n;
  input wire [CFG_W-1:0] cfg_rx_core;
  output wire [BD_WORDS_W-1:0] bd_cdc_words;
  output wire [BD_WORDS_PER_BEAT-1:0] bd_cdc_ctrl;
  output wire [BD_BLOCKS_PER_BEAT-1:0] bd_cdc_poison;
  output wire bd_cdc_valid;
  output wire bd_cdc_first;
  output wire bd_cdc_byp;
  output wire [AGE_W-1:0] bd_cdc_age;
  output wire bd_cdc_verdict_valid;
  output wire bd_cdc_verdict_bad;
  output wire bd_cdc_nack_valid;
  output wire [BD_MSG_W-1:0] bd_cdc_nack_msg;
  output wire bd_cdc_uncorr;
  output wire [STAT_W-1:0] bd_cdc_status;
  output wire bd_cdc_local_fault;
  output wire bd_cdc_remote_fault;
  output wire bd_cdc_link_up;
  output wire [CNT_N*BD_CDC_CNT_W-1:0] bd_cdc_rxcnt;
  output wire bd_cdc_rxcnt_fresh;
  output wire bd_cdc_ovf;
  output wire bd_cdc_unf;
  output wire bd_cdc_msg_ovf;
  output wire bd_cdc_ev_delete;
  output wire bd_cdc_ev_insert;

  // Crossing reset and run handshake
  wire rst_core_cross_n;
  wire rst_rx_cross_n;
  wire wr_run;
  wire rd_run;

  bd_cdc_link u_link (
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_n),
      .clk_rx          (clk_rx),
      .rst_rx_n        (rst_rx_n),
      .rst_core_cross_n(rst_core_cross_n),
      .rst_rx_cross_n  (rst_rx_cross_n),
      .wr_run          (wr_run),
      .rd_run          (rd_run)
  );

  // Beat crossing
  wire ovf_rx;

  bd_cdc_data u_data (
      .clk_rx          (clk_rx),
      .rst_rx_n        (rst_rx_n),
      .rst_rx_cross_n  (rst_rx_cross_n),
      .wr_run          (wr_run),
      .bd_pcs_rx_words (bd_pcs_rx_words),
      .bd_pcs_rx_ctrl  (bd_pcs_rx_ctrl),
      .bd_pcs_rx_poison(bd_pcs_rx_poison),
      .bd_pcs_rx_valid (bd_pcs_rx_valid),
      .bd_pcs_rx_first (bd_pcs_rx_first),
      .bd_pcs_rx_byp   (bd_pcs_rx_byp),
      .bd_pcs_rx_idle  (bd_pcs_rx_idle),
      .bd_pcs_rx_age   (bd_pcs_rx_age),
      .ovf_rx          (ovf_rx),
      .bd_cdc_ev_delete(bd_cdc_ev_delete),
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_n),
      .rst_core_cross_n(rst_core_cross_n),
      .rd_run          (rd_run),
      .bd_cdc_words    (bd_cdc_words),
      .bd_cdc_ctrl     (bd_cdc_ctrl),
      .bd_cdc_poison   (bd_cdc_poison),
      .bd_cdc_valid    (bd_cdc_valid),
      .bd_cdc_first    (bd_cdc_first),
      .bd_cdc_byp      (bd_cdc_byp),
      .bd_cdc_age      (bd_cdc_age),
      .bd_cdc_unf      (bd_cdc_unf),
      .bd_cdc_ev_insert(bd_cdc_ev_insert)
  );

  // Message crossing
  wire msg_ovf_rx;

  bd_cdc_msg u_msg (
      .clk_rx              (clk_rx),
      .rst_rx_n            (rst_rx_n),
      .rst_rx_cross_n      (rst_rx_cross_n),
      .wr_run              (wr_run),
      .bd_pcs_snoop_valid  (bd_pcs_snoop_valid),
      .bd_pcs_snoop_msg    (bd_pcs_snoop_msg),
      .bd_fcor_uncorr      (bd_fcor_uncorr),
      .bd_fcor_byp_valid   (bd_fcor_byp_valid),
      .bd_fcor_byp_bad     (bd_fcor_byp_bad),
      .msg_ovf_rx          (msg_ovf_rx),
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_n),
      .rst_core_cross_n    (rst_core_cross_n),
      .rd_run              (rd_run),
      .bd_cdc_nack_valid   (bd_cdc_nack_valid),
      .bd_cdc_nack_msg     (bd_cdc_nack_msg),
      .bd_cdc_uncorr       (bd_cdc_uncorr),
      .bd_cdc_verdict_valid(bd_cdc_verdict_valid),
      .bd_cdc_verdict_bad  (bd_cdc_verdict_bad)
  );

  // Status levels and sticky errors, cleared at once by a reset of either domain
  wire local_core;
  wire remote_core;
  genvar i;

  generate
    for (i = 0; i < STAT_W; i = i + 1) begin : g_status
      if (i < HOLD_LSB || i >= HOLD_LSB + HOLD_W) begin : g_bit
        bd_sync_bit u_sync (
            .clk  (clk_core),
            .rst_n(rst_core_cross_n),
            .d    (rx_status[i]),
            .q    (bd_cdc_status[i])
        );
      end
    end
  endgenerate

  // Cross the lane map and skew as one word, so a reader never sees old and new bits mixed
  bd_cdc_cfg #(
      .W    (HOLD_W),
      .RESET({HOLD_W{1'b0}})
  ) u_lane_word (
      .src_clk  (clk_rx),
      .src_rst_n(rst_rx_n),
      .src_word (rx_status[HOLD_LSB+:HOLD_W]),
      .dst_clk  (clk_core),
      .dst_rst_n(rst_core_cross_n),
      .dst_word (bd_cdc_status[HOLD_LSB+:HOLD_W])
  );

  bd_sync_bit u_local_sync (
      .clk  (clk_core),
      .rst_n(rst_core_cross_n),
      .d    (bd_pcs_rx_local_fault),
      .q    (local_core)
  );

  bd_sync_bit u_remote_sync (
      .clk  (clk_core),
      .rst_n(rst_core_cross_n),
      .d    (bd_pcs_rx_remote_fault),
      .q    (remote_core)
  );

  bd_sync_bit u_ovf_sync (
      .clk  (clk_core),
      .rst_n(rst_core_cross_n),
      .d    (ovf_rx),
      .q    (bd_cdc_ovf)
  );

  bd_sync_bit u_msg_ovf_sync (
      .clk  (clk_core),
      .rst_n(rst_core_cross_n),
      .d    (msg_ovf_rx),
      .q    (bd_cdc_msg_ovf)
  );

  assign bd_cdc_local_fault = !rd_run || local_core;
  assign bd_cdc_remote_fault = rd_run && !local_core && remote_core;
  assign bd_cdc_link_up = rd_run && !local_core;

  // Receive counters
  bd_cdc_rxcnt #(
      .N   (CNT_N),
      .EV_W(CNT_EV_W)
  ) u_rxcnt (
      .clk_rx            (clk_rx),
      .rst_rx_n          (rst_rx_n),
      .rx_events         (rx_events),
      .clk_core          (clk_core),
      .rst_core_cross_n  (rst_core_cross_n),
      .bd_cdc_rxcnt_snap (bd_cdc_rxcnt),
      .bd_cdc_rxcnt_fresh(bd_cdc_rxcnt_fresh)
  );

  // Receive configuration. The RX domain keeps it through a core reset, because reset
  // values there (the marker period above all) would garble the frames that cross next.
  bd_cdc_cfg #(
      .W    (CFG_W),
      .RESET(CFG_RESET)
  ) u_cfg (
      .src_clk  (clk_core),
      .src_rst_n(rst_core_n),
      .src_word (cfg_rx_core),
      .dst_clk  (clk_rx),
      .dst_rst_n(rst_rx_n),
      .dst_word (bd_cdc_cfg_rx)
  );

endmodule
