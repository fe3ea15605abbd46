// Clock crossing

module bd_cdc #(
    parameter integer             STAT_W    = 8,
    parameter integer             CNT_N     = 4,
    parameter integer             CNT_EV_W  = 8,
    parameter integer             CFG_W     = 8,
    parameter         [CFG_W-1:0] CFG_RESET = {CFG_W{1'b0}}
) (
    input  wire                      clk_rx,
    input  wire                      rst_rx_n,
    input  wire [            1023:0] bd_pcs_rx_words,
    input  wire [              15:0] bd_pcs_rx_ctrl,
    input  wire [               3:0] bd_pcs_rx_poison,
    input  wire                      bd_pcs_rx_valid,
    input  wire                      bd_pcs_rx_first,
    input  wire                      bd_pcs_rx_byp,
    input  wire [              11:0] bd_pcs_rx_age,
    input  wire                      bd_pcs_rx_local_fault,
    input  wire                      bd_pcs_rx_remote_fault,
    input  wire                      bd_pcs_snoop_valid,
    input  wire [              47:0] bd_pcs_snoop_msg,
    input  wire                      bd_fcor_uncorr,
    input  wire                      bd_fcor_byp_valid,
    input  wire                      bd_fcor_byp_bad,
    input  wire [        STAT_W-1:0] rx_status,
    input  wire [CNT_N*CNT_EV_W-1:0] rx_events,
    output wire [         CFG_W-1:0] bd_cdc_cfg_rx,
    input  wire                      clk_core,
    input  wire                      rst_core_n,
    input  wire [         CFG_W-1:0] cfg_rx_core,
    output wire [            1023:0] bd_cdc_words,
    output wire [              15:0] bd_cdc_ctrl,
    output wire [               3:0] bd_cdc_poison,
    output wire                      bd_cdc_valid,
    output wire                      bd_cdc_first,
    output wire                      bd_cdc_byp,
    output wire [              11:0] bd_cdc_age,
    output wire                      bd_cdc_verdict_valid,
    output wire                      bd_cdc_verdict_bad,
    output wire                      bd_cdc_nack_valid,
    output wire [              47:0] bd_cdc_nack_msg,
    output wire                      bd_cdc_uncorr,
    output wire [        STAT_W-1:0] bd_cdc_status,
    output wire                      bd_cdc_local_fault,
    output wire                      bd_cdc_remote_fault,
    output wire                      bd_cdc_link_up,
    output wire [      CNT_N*32-1:0] bd_cdc_rxcnt,
    output wire                      bd_cdc_rxcnt_fresh,
    output wire                      bd_cdc_ovf,
    output wire                      bd_cdc_unf,
    output wire                      bd_cdc_msg_ovf,
    output wire                      bd_cdc_ev_delete,
    output wire                      bd_cdc_ev_insert
);

  // Run handshake
  wire wr_run;
  wire rd_run;

  bd_cdc_link u_link (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clk_rx    (clk_rx),
      .rst_rx_n  (rst_rx_n),
      .wr_run    (wr_run),
      .rd_run    (rd_run)
  );

  // Beat crossing
  wire ovf_rx;

  bd_cdc_data u_data (
      .clk_rx          (clk_rx),
      .rst_rx_n        (rst_rx_n),
      .wr_run          (wr_run),
      .bd_pcs_rx_words (bd_pcs_rx_words),
      .bd_pcs_rx_ctrl  (bd_pcs_rx_ctrl),
      .bd_pcs_rx_poison(bd_pcs_rx_poison),
      .bd_pcs_rx_valid (bd_pcs_rx_valid),
      .bd_pcs_rx_first (bd_pcs_rx_first),
      .bd_pcs_rx_byp   (bd_pcs_rx_byp),
      .bd_pcs_rx_age   (bd_pcs_rx_age),
      .ovf_rx          (ovf_rx),
      .bd_cdc_ev_delete(bd_cdc_ev_delete),
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_n),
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
      .wr_run              (wr_run),
      .bd_pcs_snoop_valid  (bd_pcs_snoop_valid),
      .bd_pcs_snoop_msg    (bd_pcs_snoop_msg),
      .bd_fcor_uncorr      (bd_fcor_uncorr),
      .bd_fcor_byp_valid   (bd_fcor_byp_valid),
      .bd_fcor_byp_bad     (bd_fcor_byp_bad),
      .msg_ovf_rx          (msg_ovf_rx),
      .clk_core            (clk_core),
      .rst_core_n          (rst_core_n),
      .rd_run              (rd_run),
      .bd_cdc_nack_valid   (bd_cdc_nack_valid),
      .bd_cdc_nack_msg     (bd_cdc_nack_msg),
      .bd_cdc_uncorr       (bd_cdc_uncorr),
      .bd_cdc_verdict_valid(bd_cdc_verdict_valid),
      .bd_cdc_verdict_bad  (bd_cdc_verdict_bad)
  );

  // Status levels and sticky errors
  wire local_core;
  wire remote_core;
  genvar i;

  generate
    for (i = 0; i < STAT_W; i = i + 1) begin : g_status
      bd_sync_bit u_sync (
          .clk  (clk_core),
          .rst_n(rst_core_n),
          .d    (rx_status[i]),
          .q    (bd_cdc_status[i])
      );
    end
  endgenerate

  bd_sync_bit u_local_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (bd_pcs_rx_local_fault),
      .q    (local_core)
  );

  bd_sync_bit u_remote_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (bd_pcs_rx_remote_fault),
      .q    (remote_core)
  );

  bd_sync_bit u_ovf_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (ovf_rx),
      .q    (bd_cdc_ovf)
  );

  bd_sync_bit u_msg_ovf_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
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
      .rst_core_n        (rst_core_n),
      .bd_cdc_rxcnt_snap (bd_cdc_rxcnt),
      .bd_cdc_rxcnt_fresh(bd_cdc_rxcnt_fresh)
  );

  // Receive configuration
  bd_cdc_cfg #(
      .W    (CFG_W),
      .RESET(CFG_RESET)
  ) u_cfg (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg_core     (cfg_rx_core),
      .clk_rx       (clk_rx),
      .rst_rx_n     (rst_rx_n),
      .bd_cdc_cfg_rx(bd_cdc_cfg_rx)
  );

endmodule
