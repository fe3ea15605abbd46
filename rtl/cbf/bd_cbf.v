// Credit flow control

module bd_cbf #(
    parameter integer CLASSES   = 8,
    parameter integer CLASS_W   = 3,
    parameter integer SEGS      = 8,
    parameter integer SEG_W     = 128,
    parameter integer EMPTY_W   = 4,
    parameter integer TAG_W     = 16,
    parameter integer STATUS_W  = 3,
    parameter integer CNT_W     = 16,
    parameter integer BUF_W     = 15,
    parameter integer REL_W     = 8,
    parameter integer TIME_W    = 16,
    parameter integer MSG_WORDS = 4,
    parameter integer MSG_W     = 48,
    parameter integer EV_W      = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // configuration
    input  wire                       cfg_credit_en,
    input  wire                       cfg_retry_en,
    input  wire [  CLASSES*BUF_W-1:0] cfg_cbf_tx_buf,
    input  wire [  CLASSES*BUF_W-1:0] cfg_cbf_rx_buf,
    input  wire [         TIME_W-1:0] cfg_cbf_deadline,
    input  wire [         TIME_W-1:0] cfg_llr_refresh,
    // client TX bus
    input  wire                       tx_valid,
    output wire                       tx_ready,
    input  wire [     SEGS*SEG_W-1:0] tx_data,
    input  wire [           SEGS-1:0] tx_sop,
    input  wire [           SEGS-1:0] tx_eop,
    input  wire [           SEGS-1:0] tx_err,
    input  wire [   SEGS*EMPTY_W-1:0] tx_empty,
    input  wire [   SEGS*CLASS_W-1:0] tx_class,
    input  wire [           SEGS-1:0] tx_ts_req,
    input  wire [     SEGS*TAG_W-1:0] tx_ts_tag,
    output wire [        CLASSES-1:0] tx_credit_ok,
    // TX bus to retry
    output wire                       bd_cbf_tx_valid,
    input  wire                       bd_llr_tx_ready,
    output wire [     SEGS*SEG_W-1:0] bd_cbf_tx_data,
    output wire [           SEGS-1:0] bd_cbf_tx_sop,
    output wire [           SEGS-1:0] bd_cbf_tx_eop,
    output wire [           SEGS-1:0] bd_cbf_tx_err,
    output wire [   SEGS*EMPTY_W-1:0] bd_cbf_tx_empty,
    output wire [   SEGS*CLASS_W-1:0] bd_cbf_tx_class,
    output wire [           SEGS-1:0] bd_cbf_tx_ts_req,
    output wire [     SEGS*TAG_W-1:0] bd_cbf_tx_ts_tag,
    // client RX bus, watched
    input  wire                       rx_valid,
    input  wire [           SEGS-1:0] rx_sop,
    input  wire [           SEGS-1:0] rx_eop,
    input  wire [   SEGS*EMPTY_W-1:0] rx_empty,
    input  wire [   SEGS*CLASS_W-1:0] rx_class,
    input  wire [  SEGS*STATUS_W-1:0] rx_status,
    // credit release from the client
    input  wire                       cr_release_valid,
    input  wire [        CLASS_W-1:0] cr_release_class,
    input  wire [          REL_W-1:0] cr_release_units,
    input  wire [        CLASSES-1:0] cr_drained,
    // corrected messages
    input  wire [      MSG_WORDS-1:0] bd_mrx_msg_valid,
    input  wire [MSG_WORDS*MSG_W-1:0] bd_mrx_msg,
    // session events from retry
    input  wire                       bd_llr_cr_sent,
    input  wire [        CLASS_W-1:0] bd_llr_cr_sent_class,
    input  wire [          CNT_W-1:0] bd_llr_cr_sent_count,
    input  wire                       bd_llr_cr_sent_ahead,
    input  wire                       bd_llr_refresh,
    input  wire                       bd_llr_tx_session_up,
    input  wire                       bd_llr_tx_init_done,
    input  wire                       bd_llr_rx_init,
    input  wire                       bd_llr_rx_reset_mark,
    input  wire                       bd_llr_link_drop,
    // credit candidate for retry
    output wire                       bd_cbf_cr_due,
    output wire                       bd_cbf_cr_urgent,
    output wire [        CLASS_W-1:0] bd_cbf_cr_class,
    output wire [          CNT_W-1:0] bd_cbf_cr_count,
    output wire                       bd_cbf_cr_ahead,
    output wire                       bd_cbf_hold_init_ack,
    // events
    output wire [           EV_W-1:0] bd_cbf_ev_drop,
    output wire                       bd_cbf_ev_overflow,
    output wire                       bd_cbf_alarm_overflow
);

  // A link drop needs no action here: retry ends the open RX frame on the
  // client bus, and the next INIT restarts the TX counts
  wire unused_link_drop = bd_llr_link_drop;

  // The refresh timer runs in the retry unit, which takes every class in turn
  // from the candidate while nothing is due
  wire [TIME_W-1:0] unused_refresh = cfg_llr_refresh;

  // Every segment but the last of a frame is full, so units follow from the
  // segment count alone
  wire [SEGS*EMPTY_W-1:0] unused_rx_empty = rx_empty;

  bd_cbf_tx #(
      .CLASSES  (CLASSES),
      .CLASS_W  (CLASS_W),
      .SEGS     (SEGS),
      .SEG_W    (SEG_W),
      .EMPTY_W  (EMPTY_W),
      .TAG_W    (TAG_W),
      .CNT_W    (CNT_W),
      .BUF_W    (BUF_W),
      .MSG_WORDS(MSG_WORDS),
      .MSG_W    (MSG_W),
      .EV_W     (EV_W)
  ) u_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_credit_en       (cfg_credit_en),
      .cfg_retry_en        (cfg_retry_en),
      .cfg_cbf_tx_buf      (cfg_cbf_tx_buf),
      .tx_valid            (tx_valid),
      .tx_ready            (tx_ready),
      .tx_data             (tx_data),
      .tx_sop              (tx_sop),
      .tx_eop              (tx_eop),
      .tx_err              (tx_err),
      .tx_empty            (tx_empty),
      .tx_class            (tx_class),
      .tx_ts_req           (tx_ts_req),
      .tx_ts_tag           (tx_ts_tag),
      .tx_credit_ok        (tx_credit_ok),
      .bd_cbf_tx_valid     (bd_cbf_tx_valid),
      .bd_llr_tx_ready     (bd_llr_tx_ready),
      .bd_cbf_tx_data      (bd_cbf_tx_data),
      .bd_cbf_tx_sop       (bd_cbf_tx_sop),
      .bd_cbf_tx_eop       (bd_cbf_tx_eop),
      .bd_cbf_tx_err       (bd_cbf_tx_err),
      .bd_cbf_tx_empty     (bd_cbf_tx_empty),
      .bd_cbf_tx_class     (bd_cbf_tx_class),
      .bd_cbf_tx_ts_req    (bd_cbf_tx_ts_req),
      .bd_cbf_tx_ts_tag    (bd_cbf_tx_ts_tag),
      .bd_mrx_msg_valid    (bd_mrx_msg_valid),
      .bd_mrx_msg          (bd_mrx_msg),
      .bd_llr_tx_session_up(bd_llr_tx_session_up),
      .bd_llr_tx_init_done (bd_llr_tx_init_done),
      .bd_cbf_ev_drop      (bd_cbf_ev_drop)
  );

  bd_cbf_rx #(
      .CLASSES (CLASSES),
      .CLASS_W (CLASS_W),
      .SEGS    (SEGS),
      .STATUS_W(STATUS_W),
      .CNT_W   (CNT_W),
      .BUF_W   (BUF_W),
      .REL_W   (REL_W),
      .TIME_W  (TIME_W)
  ) u_rx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_cbf_rx_buf       (cfg_cbf_rx_buf),
      .cfg_cbf_deadline     (cfg_cbf_deadline),
      .rx_valid             (rx_valid),
      .rx_sop               (rx_sop),
      .rx_eop               (rx_eop),
      .rx_class             (rx_class),
      .rx_status            (rx_status),
      .cr_release_valid     (cr_release_valid),
      .cr_release_class     (cr_release_class),
      .cr_release_units     (cr_release_units),
      .cr_drained           (cr_drained),
      .bd_llr_cr_sent       (bd_llr_cr_sent),
      .bd_llr_cr_sent_class (bd_llr_cr_sent_class),
      .bd_llr_cr_sent_count (bd_llr_cr_sent_count),
      .bd_llr_cr_sent_ahead (bd_llr_cr_sent_ahead),
      .bd_llr_refresh       (bd_llr_refresh),
      .bd_llr_rx_init       (bd_llr_rx_init),
      .bd_llr_rx_reset_mark (bd_llr_rx_reset_mark),
      .bd_cbf_cr_due        (bd_cbf_cr_due),
      .bd_cbf_cr_urgent     (bd_cbf_cr_urgent),
      .bd_cbf_cr_class      (bd_cbf_cr_class),
      .bd_cbf_cr_count      (bd_cbf_cr_count),
      .bd_cbf_cr_ahead      (bd_cbf_cr_ahead),
      .bd_cbf_hold_init_ack (bd_cbf_hold_init_ack),
      .bd_cbf_ev_overflow   (bd_cbf_ev_overflow),
      .bd_cbf_alarm_overflow(bd_cbf_alarm_overflow)
  );

endmodule
