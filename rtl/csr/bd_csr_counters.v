// Register block statistics banks

module bd_csr_counters (
    clk,
    rst_n,
    bd_csr_addr,
    bd_csr_rd_en,
    bd_csr_cnt_hit,
    bd_csr_cnt_rdata,
    bd_cdc_rx_counters,
    bd_csr_tx_frame,
    bd_csr_tx_bytes,
    bd_mtx_ev_drop,
    bd_csr_rx_frame,
    bd_csr_rx_bytes,
    bd_csr_rx_retry,
    bd_llr_ev_link_drop,
    bd_mtx_ev_abort,
    bd_mtx_ev_debt_paid,
    bd_mtx_ev_filler,
    bd_mtx_ev_ts_lost,
    bd_pcs_ev_msg_sent,
    bd_lane_ev_inj_sym,
    bd_mrx_ev_msg_drop,
    bd_mrx_ev_empty_frame,
    bd_mrx_ev_verdict_bad,
    bd_mrx_ev_overflow,
    bd_llr_ev_nack_sent,
    bd_llr_ev_nack_taken,
    bd_llr_ev_replay,
    bd_llr_ev_timeout,
    bd_llr_ev_dup,
    bd_llr_ev_future,
    bd_llr_ev_init,
    bd_cbf_ev_drop,
    bd_cbf_ev_overflow,
    bd_cdc_ev_insert,
    bd_mrx_ev_undersize,
    bd_mrx_ev_oversize
);

  // Include the map constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = BD_APB_DATA_W;
  localparam integer ADDR_W = BD_APB_ADDR_W;

  input wire clk;
  input wire rst_n;

  // Access in decode
  input wire [ADDR_W-1:0] bd_csr_addr;
  input wire bd_csr_rd_en;
  output reg bd_csr_cnt_hit;
  output reg [WORD_W-1:0] bd_csr_cnt_rdata;

  // RX counters kept in the RX domain
  input wire [BD_RXCNT_NUM*BD_RXCNT_W-1:0] bd_cdc_rx_counters;

  // Frame events from the client bus taps, and link-down drops from the MAC and
  // the retry receiver
  input wire [BD_STAT_DROP_LINK_DOWN*BD_EV_CNT_W-1:0] bd_csr_tx_frame;
  input wire [BD_EV_BYTES_W-1:0] bd_csr_tx_bytes;
  input wire [BD_EV_CNT_W-1:0] bd_mtx_ev_drop;
  input wire [BD_STAT_DROP_LINK_DOWN*BD_EV_CNT_W-1:0] bd_csr_rx_frame;
  input wire [BD_EV_BYTES_W-1:0] bd_csr_rx_bytes;
  input wire [BD_EVS_RX_RETRY_W-1:0] bd_csr_rx_retry;
  input wire [BD_EV_LINK_DROP_W-1:0] bd_llr_ev_link_drop;

  // Unit events, counts per cycle
  input wire [BD_EVS_TX_ABORT_W-1:0] bd_mtx_ev_abort;
  input wire [BD_EVS_TX_DEBT_PAID_W-1:0] bd_mtx_ev_debt_paid;
  input wire [BD_EVS_TX_FILLER_W-1:0] bd_mtx_ev_filler;
  input wire [BD_EVS_TX_TS_LOST_W-1:0] bd_mtx_ev_ts_lost;
  input wire [BD_EVS_TX_MSG_SENT_W-1:0] bd_pcs_ev_msg_sent;
  input wire [BD_EVS_TX_INJ_SYM_W-1:0] bd_lane_ev_inj_sym;
  input wire [BD_EVS_RX_MSG_DROP_W-1:0] bd_mrx_ev_msg_drop;
  input wire [BD_EVS_RX_EMPTY_FRAME_W-1:0] bd_mrx_ev_empty_frame;
  input wire [BD_EVS_RX_VERDICT_BAD_W-1:0] bd_mrx_ev_verdict_bad;
  input wire [BD_EVS_RX_OVERFLOW_W-1:0] bd_mrx_ev_overflow;
  input wire [BD_EVS_LLR_NACK_SENT_W-1:0] bd_llr_ev_nack_sent;
  input wire [BD_EVS_LLR_NACK_TAKEN_W-1:0] bd_llr_ev_nack_taken;
  input wire [BD_EVS_LLR_REPLAY_W-1:0] bd_llr_ev_replay;
  input wire [BD_EVS_LLR_TIMEOUT_W-1:0] bd_llr_ev_timeout;
  input wire [BD_EVS_LLR_DUP_W-1:0] bd_llr_ev_dup;
  input wire [BD_EVS_LLR_FUTURE_W-1:0] bd_llr_ev_future;
  input wire [BD_EVS_LLR_INIT_W-1:0] bd_llr_ev_init;
  input wire [BD_EVS_CBF_DROP_W-1:0] bd_cbf_ev_drop;
  input wire [BD_EVS_CBF_OVERFLOW_W-1:0] bd_cbf_ev_overflow;
  input wire [BD_EVS_CDC_INSERT_W-1:0] bd_cdc_ev_insert;
  input wire [BD_EVS_RX_UNDERSIZE_W-1:0] bd_mrx_ev_undersize;
  input wire [BD_EVS_RX_OVERSIZE_W-1:0] bd_mrx_ev_oversize;

  // Decode the counter regions. The three statistics banks share the index
  // of the widest bank, and a bank is hit only below its own count.
  localparam integer STAT_LSB = BD_REG_TX_STAT_IDX_LSB;
  localparam integer STAT_IDX_W = BD_REG_EV_STAT_IDX_W;
  localparam integer STAT_BLOCK = STAT_LSB + BD_REG_TX_STAT_IDX_W;
  localparam integer EVS_BLOCK = BD_REG_EV_STAT_IDX_LSB + BD_REG_EV_STAT_IDX_W;
  localparam integer RXCNT_LSB = BD_REG_RX_CNT_IDX_LSB;
  localparam integer RXCNT_IDX_W = BD_REG_RX_CNT_IDX_W;
  localparam integer RXCNT_BLOCK = RXCNT_LSB + RXCNT_IDX_W;
  localparam integer STAT_LAST_I = BD_STAT_NUM - 1;
  localparam [STAT_IDX_W-1:0] STAT_LAST = STAT_LAST_I[STAT_IDX_W-1:0];
  localparam [RXCNT_IDX_W:0] RXCNT_END = BD_RXCNT_NUM[RXCNT_IDX_W:0];
  localparam integer EVS_LAST_I = BD_EVS_NUM - 1;
  localparam [STAT_IDX_W-1:0] EVS_LAST = EVS_LAST_I[STAT_IDX_W-1:0];

  wire                   bd_csr_tx_stat_hit;
  wire                   bd_csr_rx_stat_hit;
  wire                   bd_csr_rxcnt_hit;
  wire                   bd_csr_evs_hit;
  wire [ STAT_IDX_W-1:0] bd_csr_stat_idx;
  wire [RXCNT_IDX_W-1:0] bd_csr_rxcnt_idx;
  wire                   bd_csr_stat_hi;

  assign bd_csr_stat_idx = bd_csr_addr[STAT_LSB+:STAT_IDX_W];
  assign bd_csr_stat_hi = bd_csr_addr[STAT_LSB-1];
  assign bd_csr_rxcnt_idx = bd_csr_addr[RXCNT_LSB+:RXCNT_IDX_W];
  assign bd_csr_tx_stat_hit =
      (bd_csr_addr[ADDR_W-1:STAT_BLOCK] == BD_REG_TX_STAT[ADDR_W-1:STAT_BLOCK]) &&
      (bd_csr_stat_idx <= STAT_LAST);
  assign bd_csr_rx_stat_hit =
      (bd_csr_addr[ADDR_W-1:STAT_BLOCK] == BD_REG_RX_STAT[ADDR_W-1:STAT_BLOCK]) &&
      (bd_csr_stat_idx <= STAT_LAST);
  assign bd_csr_rxcnt_hit =
      (bd_csr_addr[ADDR_W-1:RXCNT_BLOCK] == BD_REG_RX_CNT[ADDR_W-1:RXCNT_BLOCK]) &&
      ({1'b0, bd_csr_rxcnt_idx} < RXCNT_END);
  assign bd_csr_evs_hit =
      (bd_csr_addr[ADDR_W-1:EVS_BLOCK] == BD_REG_EV_STAT[ADDR_W-1:EVS_BLOCK]) &&
      (bd_csr_stat_idx <= EVS_LAST);

  // Connect the counter banks
  wire [BD_STAT_NUM*WORD_W-1:0] tx_stat_low;
  wire [BD_STAT_NUM*WORD_W-1:0] tx_stat_high;
  wire [BD_STAT_NUM*WORD_W-1:0] rx_stat_low;
  wire [BD_STAT_NUM*WORD_W-1:0] rx_stat_high;
  wire [       BD_STAT_NUM-1:0] tx_snap_req;
  wire [       BD_STAT_NUM-1:0] rx_snap_req;
  wire [ BD_EVS_NUM*WORD_W-1:0] evs_low;
  wire [ BD_EVS_NUM*WORD_W-1:0] evs_high;
  wire [        BD_EVS_NUM-1:0] evs_snap_req;

  // Read the addressed counter
  always @(*) begin
    bd_csr_cnt_rdata = {WORD_W{1'b0}};
    bd_csr_cnt_hit   = 1'b1;
    if (bd_csr_tx_stat_hit) begin
      bd_csr_cnt_rdata = bd_csr_stat_hi ? tx_stat_high[bd_csr_stat_idx*WORD_W+:WORD_W] :
          tx_stat_low[bd_csr_stat_idx*WORD_W+:WORD_W];
    end else if (bd_csr_rx_stat_hit) begin
      bd_csr_cnt_rdata = bd_csr_stat_hi ? rx_stat_high[bd_csr_stat_idx*WORD_W+:WORD_W] :
          rx_stat_low[bd_csr_stat_idx*WORD_W+:WORD_W];
    end else if (bd_csr_evs_hit) begin
      bd_csr_cnt_rdata = bd_csr_stat_hi ? evs_high[bd_csr_stat_idx*WORD_W+:WORD_W] :
          evs_low[bd_csr_stat_idx*WORD_W+:WORD_W];
    end else if (bd_csr_rxcnt_hit) begin
      bd_csr_cnt_rdata = bd_cdc_rx_counters[bd_csr_rxcnt_idx*BD_RXCNT_W+:BD_RXCNT_W];
    end else begin
      bd_csr_cnt_hit = 1'b0;
    end
  end

  // Count the frame statistics
  wire [BD_STAT_NUM*BD_EV_BYTES_W-1:0] tx_inc;
  wire [BD_STAT_NUM*BD_EV_BYTES_W-1:0] rx_inc;
  wire [    BD_EV_NUM*BD_EV_CNT_W-1:0] tx_frame;

  assign tx_frame = {bd_mtx_ev_drop, bd_csr_tx_frame};

  genvar s;
  generate
    for (s = 0; s < BD_EV_NUM; s = s + 1) begin : g_ev
      assign tx_inc[s*BD_EV_BYTES_W+:BD_EV_BYTES_W] = {
        {(BD_EV_BYTES_W - BD_EV_CNT_W) {1'b0}}, tx_frame[s*BD_EV_CNT_W+:BD_EV_CNT_W]
      };
    end
    for (s = 0; s < BD_STAT_DROP_LINK_DOWN; s = s + 1) begin : g_rx_ev
      assign rx_inc[s*BD_EV_BYTES_W+:BD_EV_BYTES_W] = {
        {(BD_EV_BYTES_W - BD_EV_CNT_W) {1'b0}}, bd_csr_rx_frame[s*BD_EV_CNT_W+:BD_EV_CNT_W]
      };
    end
  endgenerate

  assign tx_inc[BD_STAT_BYTES_OK*BD_EV_BYTES_W+:BD_EV_BYTES_W] = bd_csr_tx_bytes;
  assign rx_inc[BD_STAT_DROP_LINK_DOWN*BD_EV_BYTES_W+:BD_EV_BYTES_W] = {
    {(BD_EV_BYTES_W - BD_EV_LINK_DROP_W) {1'b0}}, bd_llr_ev_link_drop
  };
  assign rx_inc[BD_STAT_BYTES_OK*BD_EV_BYTES_W+:BD_EV_BYTES_W] = bd_csr_rx_bytes;

  generate
    for (s = 0; s < BD_STAT_NUM; s = s + 1) begin : g_snap
      assign tx_snap_req[s] = bd_csr_rd_en && bd_csr_tx_stat_hit && !bd_csr_stat_hi &&
                              (bd_csr_stat_idx == s);
      assign rx_snap_req[s] = bd_csr_rd_en && bd_csr_rx_stat_hit && !bd_csr_stat_hi &&
                              (bd_csr_stat_idx == s);
    end
  endgenerate

  bd_csr_stat #(
      .NUM  (BD_STAT_NUM),
      .INC_W(BD_EV_BYTES_W)
  ) u_tx_stat (
      .clk             (clk),
      .rst_n           (rst_n),
      .inc             (tx_inc),
      .snap_req        (tx_snap_req),
      .bd_csr_stat_low (tx_stat_low),
      .bd_csr_stat_high(tx_stat_high)
  );

  bd_csr_stat #(
      .NUM  (BD_STAT_NUM),
      .INC_W(BD_EV_BYTES_W)
  ) u_rx_stat (
      .clk             (clk),
      .rst_n           (rst_n),
      .inc             (rx_inc),
      .snap_req        (rx_snap_req),
      .bd_csr_stat_low (rx_stat_low),
      .bd_csr_stat_high(rx_stat_high)
  );

  // Count the unit events, each widened to the bank increment
  reg [BD_EVS_NUM*BD_EVS_INC_W-1:0] evs_inc;

  always @(*) begin
    evs_inc = {(BD_EVS_NUM * BD_EVS_INC_W) {1'b0}};
    evs_inc[BD_EVS_TX_ABORT*BD_EVS_INC_W+:BD_EVS_TX_ABORT_W] = bd_mtx_ev_abort;
    evs_inc[BD_EVS_TX_DEBT_PAID*BD_EVS_INC_W+:BD_EVS_TX_DEBT_PAID_W] = bd_mtx_ev_debt_paid;
    evs_inc[BD_EVS_TX_FILLER*BD_EVS_INC_W+:BD_EVS_TX_FILLER_W] = bd_mtx_ev_filler;
    evs_inc[BD_EVS_TX_TS_LOST*BD_EVS_INC_W+:BD_EVS_TX_TS_LOST_W] = bd_mtx_ev_ts_lost;
    evs_inc[BD_EVS_TX_MSG_SENT*BD_EVS_INC_W+:BD_EVS_TX_MSG_SENT_W] = bd_pcs_ev_msg_sent;
    evs_inc[BD_EVS_TX_INJ_SYM*BD_EVS_INC_W+:BD_EVS_TX_INJ_SYM_W] = bd_lane_ev_inj_sym;
    evs_inc[BD_EVS_RX_RETRY*BD_EVS_INC_W+:BD_EVS_RX_RETRY_W] = bd_csr_rx_retry;
    evs_inc[BD_EVS_RX_MSG_DROP*BD_EVS_INC_W+:BD_EVS_RX_MSG_DROP_W] = bd_mrx_ev_msg_drop;
    evs_inc[BD_EVS_RX_EMPTY_FRAME*BD_EVS_INC_W+:BD_EVS_RX_EMPTY_FRAME_W] = bd_mrx_ev_empty_frame;
    evs_inc[BD_EVS_RX_VERDICT_BAD*BD_EVS_INC_W+:BD_EVS_RX_VERDICT_BAD_W] = bd_mrx_ev_verdict_bad;
    evs_inc[BD_EVS_RX_OVERFLOW*BD_EVS_INC_W+:BD_EVS_RX_OVERFLOW_W] = bd_mrx_ev_overflow;
    evs_inc[BD_EVS_LLR_NACK_SENT*BD_EVS_INC_W+:BD_EVS_LLR_NACK_SENT_W] = bd_llr_ev_nack_sent;
    evs_inc[BD_EVS_LLR_NACK_TAKEN*BD_EVS_INC_W+:BD_EVS_LLR_NACK_TAKEN_W] = bd_llr_ev_nack_taken;
    evs_inc[BD_EVS_LLR_REPLAY*BD_EVS_INC_W+:BD_EVS_LLR_REPLAY_W] = bd_llr_ev_replay;
    evs_inc[BD_EVS_LLR_TIMEOUT*BD_EVS_INC_W+:BD_EVS_LLR_TIMEOUT_W] = bd_llr_ev_timeout;
    evs_inc[BD_EVS_LLR_DUP*BD_EVS_INC_W+:BD_EVS_LLR_DUP_W] = bd_llr_ev_dup;
    evs_inc[BD_EVS_LLR_FUTURE*BD_EVS_INC_W+:BD_EVS_LLR_FUTURE_W] = bd_llr_ev_future;
    evs_inc[BD_EVS_LLR_INIT*BD_EVS_INC_W+:BD_EVS_LLR_INIT_W] = bd_llr_ev_init;
    evs_inc[BD_EVS_CBF_DROP*BD_EVS_INC_W+:BD_EVS_CBF_DROP_W] = bd_cbf_ev_drop;
    evs_inc[BD_EVS_CBF_OVERFLOW*BD_EVS_INC_W+:BD_EVS_CBF_OVERFLOW_W] = bd_cbf_ev_overflow;
    evs_inc[BD_EVS_CDC_INSERT*BD_EVS_INC_W+:BD_EVS_CDC_INSERT_W] = bd_cdc_ev_insert;
    evs_inc[BD_EVS_RX_UNDERSIZE*BD_EVS_INC_W+:BD_EVS_RX_UNDERSIZE_W] = bd_mrx_ev_undersize;
    evs_inc[BD_EVS_RX_OVERSIZE*BD_EVS_INC_W+:BD_EVS_RX_OVERSIZE_W] = bd_mrx_ev_oversize;
  end

  generate
    for (s = 0; s < BD_EVS_NUM; s = s + 1) begin : g_evs_snap
      assign evs_snap_req[s] = bd_csr_rd_en && bd_csr_evs_hit && !bd_csr_stat_hi &&
                               (bd_csr_stat_idx == s);
    end
  endgenerate

  bd_csr_stat #(
      .NUM  (BD_EVS_NUM),
      .INC_W(BD_EVS_INC_W)
  ) u_evs (
      .clk             (clk),
      .rst_n           (rst_n),
      .inc             (evs_inc),
      .snap_req        (evs_snap_req),
      .bd_csr_stat_low (evs_low),
      .bd_csr_stat_high(evs_high)
  );

endmodule
