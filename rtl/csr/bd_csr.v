// Register block

module bd_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    bd_cdc_rx_lock,
    bd_cdc_rx_align,
    bd_cdc_rx_skew,
    bd_cdc_rx_skew_err,
    bd_cdc_rx_map,
    bd_cdc_prbs_lock,
    bd_cdc_local_fault,
    bd_cdc_remote_fault,
    bd_cdc_deg_alarm,
    bd_cdc_uncorr,
    bd_cdc_err,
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
    bd_mrx_ev_oversize,
    bd_llr_alarm_timeout,
    bd_cbf_alarm_overflow,
    cfg_bypass,
    cfg_fault_en,
    cfg_prbs_tx_en,
    cfg_prbs_rx_en,
    cfg_retry_en,
    cfg_credit_en,
    cfg_mk_period_log2,
    cfg_lock_good,
    cfg_lock_bad,
    cfg_inj_en,
    cfg_inj_count,
    cfg_inj_mode,
    cfg_inj_lane,
    cfg_inj_period,
    cfg_inj_seed,
    cfg_deg_window,
    cfg_deg_set,
    cfg_deg_clr,
    cfg_llr_ack_frames,
    cfg_llr_ack_time,
    cfg_llr_replay_timeout,
    cfg_llr_nack_resend,
    cfg_llr_refresh,
    cfg_cbf_deadline,
    cfg_cbf_tx_buf,
    cfg_cbf_rx_buf,
    time_now,
    time_incr
);

  // Include the map constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CLASSES = BD_REG_CBF_TX_BUF_NUM;
  localparam integer BUF_W = BD_CBF_TX_BUF_UNITS_W;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BD_APB_ADDR_W-1:0] paddr;
  input wire [BD_APB_DATA_W-1:0] pwdata;
  input wire [BD_APB_STRB_W-1:0] pstrb;
  input wire [BD_APB_PROT_W-1:0] pprot;
  output wire [BD_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Status from the RX domain, already synchronized
  input wire [BD_LANE_STATUS_LOCK_W-1:0] bd_cdc_rx_lock;
  input wire bd_cdc_rx_align;
  input wire [BD_LANE_STATUS_SKEW_W-1:0] bd_cdc_rx_skew;
  input wire bd_cdc_rx_skew_err;
  input wire [BD_LANE_MAP_MAP_W-1:0] bd_cdc_rx_map;
  input wire [BD_LANE_STATUS_PRBS_LOCK_W-1:0] bd_cdc_prbs_lock;
  input wire bd_cdc_local_fault;
  input wire bd_cdc_remote_fault;
  input wire bd_cdc_deg_alarm;
  input wire bd_cdc_uncorr;
  input wire bd_cdc_err;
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

  // Alarms of the retry and credit units
  input wire bd_llr_alarm_timeout;
  input wire bd_cbf_alarm_overflow;

  // Configuration
  output wire cfg_bypass;
  output wire cfg_fault_en;
  output wire cfg_prbs_tx_en;
  output wire cfg_prbs_rx_en;
  output wire cfg_retry_en;
  output wire cfg_credit_en;
  output wire [BD_LANE_CFG_MK_PERIOD_LOG2_W-1:0] cfg_mk_period_log2;
  output wire [BD_LANE_CFG_LOCK_GOOD_W-1:0] cfg_lock_good;
  output wire [BD_LANE_CFG_LOCK_BAD_W-1:0] cfg_lock_bad;
  output wire cfg_inj_en;
  output wire [BD_INJ_CTRL_COUNT_W-1:0] cfg_inj_count;
  output wire [BD_INJ_CTRL_MODE_W-1:0] cfg_inj_mode;
  output wire [BD_INJ_CTRL_LANE_W-1:0] cfg_inj_lane;
  output wire [BD_INJ_PERIOD_VALUE_W-1:0] cfg_inj_period;
  output wire [BD_INJ_SEED_VALUE_W-1:0] cfg_inj_seed;
  output wire [BD_DEG_WINDOW_VALUE_W-1:0] cfg_deg_window;
  output wire [BD_DEG_THRESH_SET_W-1:0] cfg_deg_set;
  output wire [BD_DEG_THRESH_CLR_W-1:0] cfg_deg_clr;
  output wire [BD_LLR_ACK_FRAMES_W-1:0] cfg_llr_ack_frames;
  output wire [BD_LLR_ACK_TIME_W-1:0] cfg_llr_ack_time;
  output wire [BD_LLR_REPLAY_TIMEOUT_W-1:0] cfg_llr_replay_timeout;
  output wire [BD_LLR_NACK_RESEND_W-1:0] cfg_llr_nack_resend;
  output wire [BD_LLR_REFRESH_TIME_W-1:0] cfg_llr_refresh;
  output wire [BD_CBF_DEADLINE_TIME_W-1:0] cfg_cbf_deadline;
  output wire [CLASSES*BUF_W-1:0] cfg_cbf_tx_buf;
  output wire [CLASSES*BUF_W-1:0] cfg_cbf_rx_buf;

  // Time
  output wire [BD_TIME_W-1:0] time_now;
  output wire [BD_TIME_INCR_VALUE_W-1:0] time_incr;

  localparam integer WORD_W = BD_APB_DATA_W;
  localparam integer ADDR_W = BD_APB_ADDR_W;
  localparam integer IRQ_W = BD_IRQ_W;
  localparam integer SNAP_W = BD_TIME_W - WORD_W;

  // Take the access from the bus
  wire              bd_csr_req_s1;
  wire              bd_csr_write_s1;
  wire [ADDR_W-1:0] bd_csr_addr;
  wire [WORD_W-1:0] bd_csr_wdata_s1;
  wire [WORD_W-1:0] bd_csr_wmask;
  wire              bd_csr_err;
  wire              bd_csr_wr_en;
  wire              bd_csr_rd_en;
  reg  [WORD_W-1:0] rd_data;

  bd_csr_apb u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .bd_csr_req_s1  (bd_csr_req_s1),
      .bd_csr_write_s1(bd_csr_write_s1),
      .bd_csr_addr    (bd_csr_addr),
      .bd_csr_wdata_s1(bd_csr_wdata_s1),
      .bd_csr_wmask   (bd_csr_wmask),
      .bd_csr_err     (bd_csr_err),
      .bd_csr_rd_en   (bd_csr_rd_en),
      .bd_csr_rd_data (rd_data)
  );

  // Hold the control registers
  wire                 bd_csr_ctrl_hit;
  wire [   WORD_W-1:0] bd_csr_ctrl_rdata;
  wire [BD_TIME_W-1:0] time_load_value;
  wire [    IRQ_W-1:0] irq_enable;

  bd_csr_ctrl u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bd_csr_addr           (bd_csr_addr),
      .bd_csr_wr_en          (bd_csr_wr_en),
      .bd_csr_wdata_s1       (bd_csr_wdata_s1),
      .bd_csr_wmask          (bd_csr_wmask),
      .bd_csr_ctrl_hit       (bd_csr_ctrl_hit),
      .bd_csr_ctrl_rdata     (bd_csr_ctrl_rdata),
      .cfg_bypass            (cfg_bypass),
      .cfg_fault_en          (cfg_fault_en),
      .cfg_prbs_tx_en        (cfg_prbs_tx_en),
      .cfg_prbs_rx_en        (cfg_prbs_rx_en),
      .cfg_retry_en          (cfg_retry_en),
      .cfg_credit_en         (cfg_credit_en),
      .cfg_mk_period_log2    (cfg_mk_period_log2),
      .cfg_lock_good         (cfg_lock_good),
      .cfg_lock_bad          (cfg_lock_bad),
      .cfg_inj_en            (cfg_inj_en),
      .cfg_inj_count         (cfg_inj_count),
      .cfg_inj_mode          (cfg_inj_mode),
      .cfg_inj_lane          (cfg_inj_lane),
      .cfg_inj_period        (cfg_inj_period),
      .cfg_inj_seed          (cfg_inj_seed),
      .cfg_deg_window        (cfg_deg_window),
      .cfg_deg_set           (cfg_deg_set),
      .cfg_deg_clr           (cfg_deg_clr),
      .cfg_llr_ack_frames    (cfg_llr_ack_frames),
      .cfg_llr_ack_time      (cfg_llr_ack_time),
      .cfg_llr_replay_timeout(cfg_llr_replay_timeout),
      .cfg_llr_nack_resend   (cfg_llr_nack_resend),
      .cfg_llr_refresh       (cfg_llr_refresh),
      .cfg_cbf_deadline      (cfg_cbf_deadline),
      .cfg_cbf_tx_buf        (cfg_cbf_tx_buf),
      .cfg_cbf_rx_buf        (cfg_cbf_rx_buf),
      .time_incr             (time_incr),
      .time_load_value       (time_load_value),
      .irq_enable            (irq_enable)
  );

  // Count the statistics
  wire              bd_csr_cnt_hit;
  wire [WORD_W-1:0] bd_csr_cnt_rdata;

  bd_csr_counters u_counters (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bd_csr_addr          (bd_csr_addr),
      .bd_csr_rd_en         (bd_csr_rd_en),
      .bd_csr_cnt_hit       (bd_csr_cnt_hit),
      .bd_csr_cnt_rdata     (bd_csr_cnt_rdata),
      .bd_cdc_rx_counters   (bd_cdc_rx_counters),
      .bd_csr_tx_frame      (bd_csr_tx_frame),
      .bd_csr_tx_bytes      (bd_csr_tx_bytes),
      .bd_mtx_ev_drop       (bd_mtx_ev_drop),
      .bd_csr_rx_frame      (bd_csr_rx_frame),
      .bd_csr_rx_bytes      (bd_csr_rx_bytes),
      .bd_csr_rx_retry      (bd_csr_rx_retry),
      .bd_llr_ev_link_drop  (bd_llr_ev_link_drop),
      .bd_mtx_ev_abort      (bd_mtx_ev_abort),
      .bd_mtx_ev_debt_paid  (bd_mtx_ev_debt_paid),
      .bd_mtx_ev_filler     (bd_mtx_ev_filler),
      .bd_mtx_ev_ts_lost    (bd_mtx_ev_ts_lost),
      .bd_pcs_ev_msg_sent   (bd_pcs_ev_msg_sent),
      .bd_lane_ev_inj_sym   (bd_lane_ev_inj_sym),
      .bd_mrx_ev_msg_drop   (bd_mrx_ev_msg_drop),
      .bd_mrx_ev_empty_frame(bd_mrx_ev_empty_frame),
      .bd_mrx_ev_verdict_bad(bd_mrx_ev_verdict_bad),
      .bd_mrx_ev_overflow   (bd_mrx_ev_overflow),
      .bd_llr_ev_nack_sent  (bd_llr_ev_nack_sent),
      .bd_llr_ev_nack_taken (bd_llr_ev_nack_taken),
      .bd_llr_ev_replay     (bd_llr_ev_replay),
      .bd_llr_ev_timeout    (bd_llr_ev_timeout),
      .bd_llr_ev_dup        (bd_llr_ev_dup),
      .bd_llr_ev_future     (bd_llr_ev_future),
      .bd_llr_ev_init       (bd_llr_ev_init),
      .bd_cbf_ev_drop       (bd_cbf_ev_drop),
      .bd_cbf_ev_overflow   (bd_cbf_ev_overflow),
      .bd_cdc_ev_insert     (bd_cdc_ev_insert),
      .bd_mrx_ev_undersize  (bd_mrx_ev_undersize),
      .bd_mrx_ev_oversize   (bd_mrx_ev_oversize)
  );

  // Register the status inputs
  reg [     BD_LANE_STATUS_LOCK_W-1:0] lock_s1;
  reg                                  align_s1;
  reg [     BD_LANE_STATUS_SKEW_W-1:0] skew_s1;
  reg                                  skew_err_s1;
  reg [         BD_LANE_MAP_MAP_W-1:0] map_s1;
  reg [BD_LANE_STATUS_PRBS_LOCK_W-1:0] prbs_lock_s1;
  reg                                  local_fault_s1;
  reg                                  remote_fault_s1;
  reg                                  deg_alarm_s1;
  reg                                  uncorr_s1;
  reg                                  cdc_err_s1;
  reg                                  retry_timeout_s1;
  reg                                  credit_overflow_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_s1            <= {BD_LANE_STATUS_LOCK_W{1'b0}};
      align_s1           <= 1'b0;
      skew_s1            <= {BD_LANE_STATUS_SKEW_W{1'b0}};
      skew_err_s1        <= 1'b0;
      map_s1             <= {BD_LANE_MAP_MAP_W{1'b0}};
      prbs_lock_s1       <= {BD_LANE_STATUS_PRBS_LOCK_W{1'b0}};
      local_fault_s1     <= 1'b0;
      remote_fault_s1    <= 1'b0;
      deg_alarm_s1       <= 1'b0;
      uncorr_s1          <= 1'b0;
      cdc_err_s1         <= 1'b0;
      retry_timeout_s1   <= 1'b0;
      credit_overflow_s1 <= 1'b0;
    end else begin
      lock_s1            <= bd_cdc_rx_lock;
      align_s1           <= bd_cdc_rx_align;
      skew_s1            <= bd_cdc_rx_skew;
      skew_err_s1        <= bd_cdc_rx_skew_err;
      map_s1             <= bd_cdc_rx_map;
      prbs_lock_s1       <= bd_cdc_prbs_lock;
      local_fault_s1     <= bd_cdc_local_fault;
      remote_fault_s1    <= bd_cdc_remote_fault;
      deg_alarm_s1       <= bd_cdc_deg_alarm;
      uncorr_s1          <= bd_cdc_uncorr;
      cdc_err_s1         <= bd_cdc_err;
      retry_timeout_s1   <= bd_llr_alarm_timeout;
      credit_overflow_s1 <= bd_cbf_alarm_overflow;
    end
  end

  // Build word views of the status registers
  reg  [   WORD_W-1:0] lane_status_word;
  reg  [   WORD_W-1:0] link_status_word;
  wire [    IRQ_W-1:0] irq_status;
  wire [BD_TIME_W-1:0] time_value;
  reg  [   SNAP_W-1:0] time_snap_q;

  always @(*) begin
    lane_status_word = {WORD_W{1'b0}};
    lane_status_word[BD_LANE_STATUS_LOCK_LSB+:BD_LANE_STATUS_LOCK_W] = lock_s1;
    lane_status_word[BD_LANE_STATUS_PRBS_LOCK_LSB+:BD_LANE_STATUS_PRBS_LOCK_W] = prbs_lock_s1;
    lane_status_word[BD_LANE_STATUS_ALIGN_LSB] = align_s1;
    lane_status_word[BD_LANE_STATUS_SKEW_ERR_LSB] = skew_err_s1;
    lane_status_word[BD_LANE_STATUS_SKEW_LSB+:BD_LANE_STATUS_SKEW_W] = skew_s1;

    link_status_word = {WORD_W{1'b0}};
    link_status_word[BD_LINK_STATUS_LOCAL_FAULT_LSB] = local_fault_s1;
    link_status_word[BD_LINK_STATUS_REMOTE_FAULT_LSB] = remote_fault_s1;
    link_status_word[BD_LINK_STATUS_DEG_ALARM_LSB] = deg_alarm_s1;
    link_status_word[BD_LINK_STATUS_CDC_ERR_LSB] = cdc_err_s1;
  end

  // Select the read data
  reg rd_mapped;
  reg rd_only;

  always @(*) begin
    rd_data   = {WORD_W{1'b0}};
    rd_mapped = 1'b1;
    rd_only   = 1'b0;
    if (bd_csr_cnt_hit) begin
      rd_only = 1'b1;
      rd_data = bd_csr_cnt_rdata;
    end else if (bd_csr_ctrl_hit) begin
      rd_data = bd_csr_ctrl_rdata;
    end else begin
      case (bd_csr_addr)
        BD_REG_ID: begin
          rd_data = BD_REG_ID_RESET;
          rd_only = 1'b1;
        end
        BD_REG_VERSION: begin
          rd_data = BD_REG_VERSION_RESET;
          rd_only = 1'b1;
        end
        BD_REG_TIME_NOW0: begin
          rd_data = time_value[WORD_W-1:0];
          rd_only = 1'b1;
        end
        BD_REG_TIME_NOW1: begin
          rd_data = time_snap_q[WORD_W-1:0];
          rd_only = 1'b1;
        end
        BD_REG_TIME_NOW2: begin
          rd_data = {{(WORD_W - BD_TIME_NOW2_VALUE_W) {1'b0}}, time_snap_q[SNAP_W-1:WORD_W]};
          rd_only = 1'b1;
        end
        BD_REG_LANE_STATUS: begin
          rd_data = lane_status_word;
          rd_only = 1'b1;
        end
        BD_REG_LANE_MAP: begin
          rd_data = {{(WORD_W - BD_LANE_MAP_MAP_W) {1'b0}}, map_s1};
          rd_only = 1'b1;
        end
        BD_REG_LINK_STATUS: begin
          rd_data = link_status_word;
          rd_only = 1'b1;
        end
        BD_REG_IRQ_STATUS: rd_data = {{(WORD_W - IRQ_W) {1'b0}}, irq_status};
        BD_REG_IRQ_PENDING: begin
          rd_data = {{(WORD_W - IRQ_W) {1'b0}}, irq_status & irq_enable};
          rd_only = 1'b1;
        end
        default: rd_mapped = 1'b0;
      endcase
    end
  end

  // Check the access
  assign bd_csr_err   = ~rd_mapped | (bd_csr_write_s1 & rd_only);
  assign bd_csr_wr_en = bd_csr_req_s1 & bd_csr_write_s1 & ~bd_csr_err;
  assign bd_csr_rd_en = bd_csr_req_s1 & ~bd_csr_write_s1 & ~bd_csr_err;

  // Decode the commands
  wire [IRQ_W-1:0] irq_clear;
  wire             time_load;

  assign irq_clear = (bd_csr_wr_en && (bd_csr_addr == BD_REG_IRQ_STATUS)) ?
      (bd_csr_wdata_s1[IRQ_W-1:0] & bd_csr_wmask[IRQ_W-1:0]) : {IRQ_W{1'b0}};
  assign time_load = bd_csr_wr_en && (bd_csr_addr == BD_REG_TIME_CMD) &&
                     bd_csr_wmask[BD_TIME_CMD_LOAD_LSB] && bd_csr_wdata_s1[BD_TIME_CMD_LOAD_LSB];

  // Snapshot the time on a low-word read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_snap_q <= {SNAP_W{1'b0}};
    end else if (bd_csr_rd_en && (bd_csr_addr == BD_REG_TIME_NOW0)) begin
      time_snap_q <= time_value[BD_TIME_W-1:WORD_W];
    end
  end

  // Count the time
  bd_csr_time u_time (
      .clk            (clk),
      .rst_n          (rst_n),
      .incr           (time_incr),
      .load           (time_load),
      .load_value     (time_load_value),
      .bd_csr_time_now(time_value)
  );

  assign time_now = time_value;

  // Collect the interrupts
  bd_csr_irq u_irq (
      .clk              (clk),
      .rst_n            (rst_n),
      .lock             (lock_s1),
      .align            (align_s1),
      .local_fault      (local_fault_s1),
      .remote_fault     (remote_fault_s1),
      .deg_alarm        (deg_alarm_s1),
      .uncorr           (uncorr_s1),
      .cdc_err          (cdc_err_s1),
      .skew_err         (skew_err_s1),
      .credit_overflow  (credit_overflow_s1),
      .retry_timeout    (retry_timeout_s1),
      .clear            (irq_clear),
      .enable           (irq_enable),
      .bd_csr_irq_status(irq_status),
      .bd_csr_irq       (irq)
  );

endmodule
