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
  localparam integer WADDR_W = ADDR_W - 2;
  localparam integer IRQ_W = BD_IRQ_W;
  localparam [3:0] MK_LOG2_MAX = 4'd13;
  localparam [3:0] LOCK_MIN = 4'd1;

  // Ignore the byte offset and the protection level
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] unused_addr = paddr[1:0];
  wire [2:0] unused_prot = pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge a write under the byte strobes
  function automatic [WORD_W-1:0] bd_csr_merge;
    input [WORD_W-1:0] current;
    input [WORD_W-1:0] data;
    input [WORD_W-1:0] mask;
    begin
      bd_csr_merge = (current & ~mask) | (data & mask);
    end
  endfunction

  // Capture the setup phase
  reg                      bd_csr_req_s1;
  reg                      bd_csr_write_s1;
  reg  [      WADDR_W-1:0] bd_csr_waddr_s1;
  reg  [       WORD_W-1:0] bd_csr_wdata_s1;
  reg  [BD_APB_STRB_W-1:0] bd_csr_strb_s1;
  wire                     bd_csr_setup;

  assign bd_csr_setup = psel & ~penable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_csr_req_s1   <= 1'b0;
      bd_csr_write_s1 <= 1'b0;
      bd_csr_waddr_s1 <= {WADDR_W{1'b0}};
      bd_csr_wdata_s1 <= {WORD_W{1'b0}};
      bd_csr_strb_s1  <= 4'd0;
    end else begin
      bd_csr_req_s1 <= bd_csr_setup;
      if (bd_csr_setup) begin
        bd_csr_write_s1 <= pwrite;
        bd_csr_waddr_s1 <= paddr[ADDR_W-1:2];
        bd_csr_wdata_s1 <= pwdata;
        bd_csr_strb_s1  <= pstrb;
      end
    end
  end

  wire [ADDR_W-1:0] bd_csr_addr;
  wire [WORD_W-1:0] bd_csr_wmask;

  assign bd_csr_addr = {bd_csr_waddr_s1, 2'b00};
  assign bd_csr_wmask = {
    {8{bd_csr_strb_s1[3]}}, {8{bd_csr_strb_s1[2]}}, {8{bd_csr_strb_s1[1]}}, {8{bd_csr_strb_s1[0]}}
  };

  // Decode the counter regions
  localparam integer STAT_IDX_W = 5;
  localparam integer RXCNT_IDX_W = 7;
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

  assign bd_csr_stat_idx = bd_csr_addr[7:3];
  assign bd_csr_stat_hi = bd_csr_addr[2];
  assign bd_csr_rxcnt_idx = bd_csr_addr[8:2];
  assign bd_csr_tx_stat_hit = (bd_csr_addr[11:8] == BD_REG_TX_STAT[11:8]) &&
                              (bd_csr_stat_idx <= STAT_LAST);
  assign bd_csr_rx_stat_hit = (bd_csr_addr[11:8] == BD_REG_RX_STAT[11:8]) &&
                              (bd_csr_stat_idx <= STAT_LAST);
  assign bd_csr_rxcnt_hit = (bd_csr_addr[11:9] == BD_REG_RX_CNT[11:9]) &&
                            ({1'b0, bd_csr_rxcnt_idx} < RXCNT_END);
  assign bd_csr_evs_hit = (bd_csr_addr[11:8] == BD_REG_EV_STAT[11:8]) &&
                          (bd_csr_stat_idx <= EVS_LAST);

  // Hold the control registers
  reg [                      WORD_W-1:0] scratch_q;
  reg                                    bypass_q;
  reg                                    fault_en_q;
  reg                                    prbs_tx_en_q;
  reg                                    prbs_rx_en_q;
  reg                                    retry_en_q;
  reg                                    credit_en_q;
  reg [BD_LANE_CFG_MK_PERIOD_LOG2_W-1:0] mk_period_log2_q;
  reg [     BD_LANE_CFG_LOCK_GOOD_W-1:0] lock_good_q;
  reg [      BD_LANE_CFG_LOCK_BAD_W-1:0] lock_bad_q;
  reg                                    inj_en_q;
  reg [         BD_INJ_CTRL_COUNT_W-1:0] inj_count_q;
  reg [          BD_INJ_CTRL_MODE_W-1:0] inj_mode_q;
  reg [          BD_INJ_CTRL_LANE_W-1:0] inj_lane_q;
  reg [       BD_INJ_PERIOD_VALUE_W-1:0] inj_period_q;
  reg [         BD_INJ_SEED_VALUE_W-1:0] inj_seed_q;
  reg [       BD_DEG_WINDOW_VALUE_W-1:0] deg_window_q;
  reg [         BD_DEG_THRESH_SET_W-1:0] deg_set_q;
  reg [         BD_DEG_THRESH_CLR_W-1:0] deg_clr_q;
  reg [         BD_LLR_ACK_FRAMES_W-1:0] llr_ack_frames_q;
  reg [           BD_LLR_ACK_TIME_W-1:0] llr_ack_time_q;
  reg [     BD_LLR_REPLAY_TIMEOUT_W-1:0] llr_replay_q;
  reg [        BD_LLR_NACK_RESEND_W-1:0] llr_nack_q;
  reg [       BD_LLR_REFRESH_TIME_W-1:0] llr_refresh_q;
  reg [      BD_CBF_DEADLINE_TIME_W-1:0] cbf_deadline_q;
  reg [                       BUF_W-1:0] cbf_tx_buf_q       [0:CLASSES-1];
  reg [                       BUF_W-1:0] cbf_rx_buf_q       [0:CLASSES-1];
  reg [        BD_TIME_INCR_VALUE_W-1:0] time_incr_q;
  reg [       BD_TIME_LOAD0_VALUE_W-1:0] time_load0_q;
  reg [       BD_TIME_LOAD1_VALUE_W-1:0] time_load1_q;
  reg [       BD_TIME_LOAD2_VALUE_W-1:0] time_load2_q;
  reg [            BD_TIME_W-WORD_W-1:0] time_snap_q;
  reg [                       IRQ_W-1:0] irq_enable_q;

  // Register the status inputs
  reg [       BD_LANE_STATUS_LOCK_W-1:0] lock_s1;
  reg                                    align_s1;
  reg [       BD_LANE_STATUS_SKEW_W-1:0] skew_s1;
  reg                                    skew_err_s1;
  reg [           BD_LANE_MAP_MAP_W-1:0] map_s1;
  reg [  BD_LANE_STATUS_PRBS_LOCK_W-1:0] prbs_lock_s1;
  reg                                    local_fault_s1;
  reg                                    remote_fault_s1;
  reg                                    deg_alarm_s1;
  reg                                    uncorr_s1;
  reg                                    cdc_err_s1;
  reg                                    retry_timeout_s1;
  reg                                    credit_overflow_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_s1            <= 8'd0;
      align_s1           <= 1'b0;
      skew_s1            <= 6'd0;
      skew_err_s1        <= 1'b0;
      map_s1             <= 24'd0;
      prbs_lock_s1       <= 8'd0;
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

  // Build word views of the registers
  wire [WORD_W-1:0] ctrl_word;
  wire [WORD_W-1:0] lane_cfg_word;
  wire [WORD_W-1:0] inj_ctrl_word;
  wire [WORD_W-1:0] deg_thresh_word;
  wire [WORD_W-1:0] llr_ack_word;
  wire [WORD_W-1:0] lane_status_word;
  wire [WORD_W-1:0] link_status_word;
  wire [IRQ_W-1:0] irq_status;
  wire [BD_TIME_W-1:0] time_value;

  assign ctrl_word = {
    26'd0, credit_en_q, retry_en_q, prbs_rx_en_q, prbs_tx_en_q, fault_en_q, bypass_q
  };
  assign lane_cfg_word = {16'd0, lock_bad_q, lock_good_q, 4'd0, mk_period_log2_q};
  assign inj_ctrl_word = {9'd0, inj_lane_q, 2'd0, inj_mode_q, 3'd0, inj_count_q, 7'd0, inj_en_q};
  assign deg_thresh_word = {deg_clr_q, deg_set_q};
  assign llr_ack_word = {llr_ack_time_q, 8'd0, llr_ack_frames_q};
  assign lane_status_word = {2'd0, skew_s1, 6'd0, skew_err_s1, align_s1, prbs_lock_s1, lock_s1};
  assign link_status_word = {28'd0, cdc_err_s1, deg_alarm_s1, remote_fault_s1, local_fault_s1};

  // Connect the counter banks
  wire [BD_STAT_NUM*32-1:0] tx_stat_low;
  wire [BD_STAT_NUM*32-1:0] tx_stat_high;
  wire [BD_STAT_NUM*32-1:0] rx_stat_low;
  wire [BD_STAT_NUM*32-1:0] rx_stat_high;
  wire [   BD_STAT_NUM-1:0] tx_snap_req;
  wire [   BD_STAT_NUM-1:0] rx_snap_req;
  wire [ BD_EVS_NUM*32-1:0] evs_low;
  wire [ BD_EVS_NUM*32-1:0] evs_high;
  wire [    BD_EVS_NUM-1:0] evs_snap_req;

  // Select the read data
  reg  [        WORD_W-1:0] rd_data;
  reg                       rd_mapped;
  reg                       rd_only;

  always @(*) begin
    rd_data   = {WORD_W{1'b0}};
    rd_mapped = 1'b1;
    rd_only   = 1'b0;
    if (bd_csr_tx_stat_hit) begin
      rd_only = 1'b1;
      rd_data = bd_csr_stat_hi ? tx_stat_high[bd_csr_stat_idx*32+:32] :
          tx_stat_low[bd_csr_stat_idx*32+:32];
    end else if (bd_csr_rx_stat_hit) begin
      rd_only = 1'b1;
      rd_data = bd_csr_stat_hi ? rx_stat_high[bd_csr_stat_idx*32+:32] :
          rx_stat_low[bd_csr_stat_idx*32+:32];
    end else if (bd_csr_evs_hit) begin
      rd_only = 1'b1;
      rd_data = bd_csr_stat_hi ? evs_high[bd_csr_stat_idx*32+:32] : evs_low[bd_csr_stat_idx*32+:32];
    end else if (bd_csr_rxcnt_hit) begin
      rd_only = 1'b1;
      rd_data = bd_cdc_rx_counters[bd_csr_rxcnt_idx*BD_RXCNT_W+:BD_RXCNT_W];
    end else if ((bd_csr_addr[11:5] == BD_REG_CBF_TX_BUF[11:5]) ||
                 (bd_csr_addr[11:5] == BD_REG_CBF_RX_BUF[11:5])) begin
      rd_data = {
        17'd0, bd_csr_addr[5] ? cbf_rx_buf_q[bd_csr_addr[4:2]] : cbf_tx_buf_q[bd_csr_addr[4:2]]
      };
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
        BD_REG_SCRATCH: rd_data = scratch_q;
        BD_REG_CTRL: rd_data = ctrl_word;
        BD_REG_LANE_CFG: rd_data = lane_cfg_word;
        BD_REG_INJ_CTRL: rd_data = inj_ctrl_word;
        BD_REG_INJ_PERIOD: rd_data = {16'd0, inj_period_q};
        BD_REG_INJ_SEED: rd_data = {16'd0, inj_seed_q};
        BD_REG_DEG_WINDOW: rd_data = deg_window_q;
        BD_REG_DEG_THRESH: rd_data = deg_thresh_word;
        BD_REG_LLR_ACK: rd_data = llr_ack_word;
        BD_REG_LLR_REPLAY: rd_data = {12'd0, llr_replay_q};
        BD_REG_LLR_NACK: rd_data = {16'd0, llr_nack_q};
        BD_REG_LLR_REFRESH: rd_data = {16'd0, llr_refresh_q};
        BD_REG_CBF_DEADLINE: rd_data = {16'd0, cbf_deadline_q};
        BD_REG_TIME_INCR: rd_data = time_incr_q;
        BD_REG_TIME_LOAD0: rd_data = time_load0_q;
        BD_REG_TIME_LOAD1: rd_data = time_load1_q;
        BD_REG_TIME_LOAD2: rd_data = {16'd0, time_load2_q};
        BD_REG_TIME_CMD: rd_data = {WORD_W{1'b0}};
        BD_REG_TIME_NOW0: begin
          rd_data = time_value[31:0];
          rd_only = 1'b1;
        end
        BD_REG_TIME_NOW1: begin
          rd_data = time_snap_q[31:0];
          rd_only = 1'b1;
        end
        BD_REG_TIME_NOW2: begin
          rd_data = {16'd0, time_snap_q[47:32]};
          rd_only = 1'b1;
        end
        BD_REG_LANE_STATUS: begin
          rd_data = lane_status_word;
          rd_only = 1'b1;
        end
        BD_REG_LANE_MAP: begin
          rd_data = {8'd0, map_s1};
          rd_only = 1'b1;
        end
        BD_REG_LINK_STATUS: begin
          rd_data = link_status_word;
          rd_only = 1'b1;
        end
        BD_REG_IRQ_STATUS: rd_data = {{(WORD_W - IRQ_W) {1'b0}}, irq_status};
        BD_REG_IRQ_ENABLE: rd_data = {{(WORD_W - IRQ_W) {1'b0}}, irq_enable_q};
        BD_REG_IRQ_PENDING: begin
          rd_data = {{(WORD_W - IRQ_W) {1'b0}}, irq_status & irq_enable_q};
          rd_only = 1'b1;
        end
        default: rd_mapped = 1'b0;
      endcase
    end
  end

  // Check the access
  wire bd_csr_err;
  wire bd_csr_wr_en;
  wire bd_csr_rd_en;

  assign bd_csr_err   = ~rd_mapped | (bd_csr_write_s1 & rd_only);
  assign bd_csr_wr_en = bd_csr_req_s1 & bd_csr_write_s1 & ~bd_csr_err;
  assign bd_csr_rd_en = bd_csr_req_s1 & ~bd_csr_write_s1 & ~bd_csr_err;

  // Answer one cycle after the decode. Reset drives pready and pslverr high,
  // so an access that overlaps reset ends at once with an error.
  reg              bd_csr_ready_q;
  reg              bd_csr_slverr_q;
  reg [WORD_W-1:0] bd_csr_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_csr_ready_q  <= 1'b1;
      bd_csr_slverr_q <= 1'b1;
      bd_csr_rdata_q  <= {WORD_W{1'b0}};
    end else begin
      bd_csr_ready_q <= bd_csr_req_s1;
      if (bd_csr_req_s1) begin
        bd_csr_slverr_q <= bd_csr_err;
        bd_csr_rdata_q  <= bd_csr_rd_en ? rd_data : {WORD_W{1'b0}};
      end
    end
  end

  assign pready  = bd_csr_ready_q;
  assign pslverr = bd_csr_slverr_q;
  assign prdata  = bd_csr_rdata_q;

  // Form the write data
  wire [                      WORD_W-1:0] wr_buf;
  wire [                       IRQ_W-1:0] irq_clear;
  wire                                    time_load;
  wire [BD_LANE_CFG_MK_PERIOD_LOG2_W-1:0] wr_mk_period_log2;
  wire [     BD_LANE_CFG_LOCK_GOOD_W-1:0] wr_lock_good;
  wire [      BD_LANE_CFG_LOCK_BAD_W-1:0] wr_lock_bad;

  // Merge into the read view of the addressed register
  assign wr_buf = bd_csr_merge(rd_data, bd_csr_wdata_s1, bd_csr_wmask);

  // Clamp the marker period to 2..13 and the lock counts to at least 1
  assign wr_mk_period_log2 =
      (wr_buf[3:0] < BD_MK_PERIOD_LOG2_MIN) ? BD_MK_PERIOD_LOG2_MIN :
      (wr_buf[3:0] > MK_LOG2_MAX) ? MK_LOG2_MAX : wr_buf[3:0];
  assign wr_lock_good = (wr_buf[11:8] == 4'd0) ? LOCK_MIN : wr_buf[11:8];
  assign wr_lock_bad = (wr_buf[15:12] == 4'd0) ? LOCK_MIN : wr_buf[15:12];

  assign irq_clear = (bd_csr_wr_en && (bd_csr_addr == BD_REG_IRQ_STATUS)) ?
      (bd_csr_wdata_s1[IRQ_W-1:0] & bd_csr_wmask[IRQ_W-1:0]) : {IRQ_W{1'b0}};
  assign time_load = bd_csr_wr_en && (bd_csr_addr == BD_REG_TIME_CMD) &&
                     bd_csr_strb_s1[0] && bd_csr_wdata_s1[BD_TIME_CMD_LOAD_LSB];

  // Write the control registers
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q        <= BD_SCRATCH_VALUE_RESET;
      bypass_q         <= BD_CTRL_BYPASS_RESET;
      fault_en_q       <= BD_CTRL_FAULT_EN_RESET;
      prbs_tx_en_q     <= BD_CTRL_PRBS_TX_EN_RESET;
      prbs_rx_en_q     <= BD_CTRL_PRBS_RX_EN_RESET;
      retry_en_q       <= BD_CTRL_RETRY_EN_RESET;
      credit_en_q      <= BD_CTRL_CREDIT_EN_RESET;
      mk_period_log2_q <= BD_LANE_CFG_MK_PERIOD_LOG2_RESET;
      lock_good_q      <= BD_LANE_CFG_LOCK_GOOD_RESET;
      lock_bad_q       <= BD_LANE_CFG_LOCK_BAD_RESET;
      inj_en_q         <= BD_INJ_CTRL_EN_RESET;
      inj_count_q      <= BD_INJ_CTRL_COUNT_RESET;
      inj_mode_q       <= BD_INJ_CTRL_MODE_RESET;
      inj_lane_q       <= BD_INJ_CTRL_LANE_RESET;
      inj_period_q     <= BD_INJ_PERIOD_VALUE_RESET;
      inj_seed_q       <= BD_INJ_SEED_VALUE_RESET;
      deg_window_q     <= BD_DEG_WINDOW_VALUE_RESET;
      deg_set_q        <= BD_DEG_THRESH_SET_RESET;
      deg_clr_q        <= BD_DEG_THRESH_CLR_RESET;
      llr_ack_frames_q <= BD_LLR_ACK_FRAMES_RESET;
      llr_ack_time_q   <= BD_LLR_ACK_TIME_RESET;
      llr_replay_q     <= BD_LLR_REPLAY_TIMEOUT_RESET;
      llr_nack_q       <= BD_LLR_NACK_RESEND_RESET;
      llr_refresh_q    <= BD_LLR_REFRESH_TIME_RESET;
      cbf_deadline_q   <= BD_CBF_DEADLINE_TIME_RESET;
      for (c = 0; c < CLASSES; c = c + 1) begin
        cbf_tx_buf_q[c] <= BD_CBF_TX_BUF_UNITS_RESET;
        cbf_rx_buf_q[c] <= BD_CBF_RX_BUF_UNITS_RESET;
      end
      time_incr_q  <= BD_TIME_INCR_VALUE_RESET;
      time_load0_q <= BD_TIME_LOAD0_VALUE_RESET;
      time_load1_q <= BD_TIME_LOAD1_VALUE_RESET;
      time_load2_q <= BD_TIME_LOAD2_VALUE_RESET;
      irq_enable_q <= {IRQ_W{1'b0}};
    end else if (bd_csr_wr_en) begin
      case (bd_csr_addr)
        BD_REG_SCRATCH:      scratch_q <= wr_buf;
        BD_REG_CTRL: begin
          bypass_q     <= wr_buf[BD_CTRL_BYPASS_LSB];
          fault_en_q   <= wr_buf[BD_CTRL_FAULT_EN_LSB];
          prbs_tx_en_q <= wr_buf[BD_CTRL_PRBS_TX_EN_LSB];
          prbs_rx_en_q <= wr_buf[BD_CTRL_PRBS_RX_EN_LSB];
          retry_en_q   <= wr_buf[BD_CTRL_RETRY_EN_LSB];
          credit_en_q  <= wr_buf[BD_CTRL_CREDIT_EN_LSB];
        end
        BD_REG_LANE_CFG: begin
          mk_period_log2_q <= wr_mk_period_log2;
          lock_good_q      <= wr_lock_good;
          lock_bad_q       <= wr_lock_bad;
        end
        BD_REG_INJ_CTRL: begin
          inj_en_q    <= wr_buf[BD_INJ_CTRL_EN_LSB];
          inj_count_q <= wr_buf[BD_INJ_CTRL_COUNT_LSB+:BD_INJ_CTRL_COUNT_W];
          inj_mode_q  <= wr_buf[BD_INJ_CTRL_MODE_LSB+:BD_INJ_CTRL_MODE_W];
          inj_lane_q  <= wr_buf[BD_INJ_CTRL_LANE_LSB+:BD_INJ_CTRL_LANE_W];
        end
        BD_REG_INJ_PERIOD:   inj_period_q <= wr_buf[15:0];
        BD_REG_INJ_SEED:     inj_seed_q <= wr_buf[15:0];
        BD_REG_DEG_WINDOW:   deg_window_q <= wr_buf;
        BD_REG_DEG_THRESH: begin
          deg_set_q <= wr_buf[BD_DEG_THRESH_SET_LSB+:BD_DEG_THRESH_SET_W];
          deg_clr_q <= wr_buf[BD_DEG_THRESH_CLR_LSB+:BD_DEG_THRESH_CLR_W];
        end
        BD_REG_LLR_ACK: begin
          llr_ack_frames_q <= wr_buf[BD_LLR_ACK_FRAMES_LSB+:BD_LLR_ACK_FRAMES_W];
          llr_ack_time_q   <= wr_buf[BD_LLR_ACK_TIME_LSB+:BD_LLR_ACK_TIME_W];
        end
        BD_REG_LLR_REPLAY:   llr_replay_q <= wr_buf[19:0];
        BD_REG_LLR_NACK:     llr_nack_q <= wr_buf[15:0];
        BD_REG_LLR_REFRESH:  llr_refresh_q <= wr_buf[15:0];
        BD_REG_CBF_DEADLINE: cbf_deadline_q <= wr_buf[15:0];
        BD_REG_TIME_INCR:    time_incr_q <= wr_buf;
        BD_REG_TIME_LOAD0:   time_load0_q <= wr_buf;
        BD_REG_TIME_LOAD1:   time_load1_q <= wr_buf;
        BD_REG_TIME_LOAD2:   time_load2_q <= wr_buf[15:0];
        BD_REG_IRQ_ENABLE:   irq_enable_q <= wr_buf[IRQ_W-1:0];
        default: begin
          if (bd_csr_addr[11:5] == BD_REG_CBF_TX_BUF[11:5]) begin
            cbf_tx_buf_q[bd_csr_addr[4:2]] <= wr_buf[BUF_W-1:0];
          end
          if (bd_csr_addr[11:5] == BD_REG_CBF_RX_BUF[11:5]) begin
            cbf_rx_buf_q[bd_csr_addr[4:2]] <= wr_buf[BUF_W-1:0];
          end
        end
      endcase
    end
  end

  // Snapshot the time on a low-word read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_snap_q <= 48'd0;
    end else if (bd_csr_rd_en && (bd_csr_addr == BD_REG_TIME_NOW0)) begin
      time_snap_q <= time_value[79:32];
    end
  end

  // Count the time
  bd_csr_time u_time (
      .clk            (clk),
      .rst_n          (rst_n),
      .incr           (time_incr_q),
      .load           (time_load),
      .load_value     ({time_load2_q, time_load1_q, time_load0_q}),
      .bd_csr_time_now(time_value)
  );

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
      .enable           (irq_enable_q),
      .bd_csr_irq_status(irq_status),
      .bd_csr_irq       (irq)
  );

  // Drive the configuration outputs
  assign cfg_bypass             = bypass_q;
  assign cfg_fault_en           = fault_en_q;
  assign cfg_prbs_tx_en         = prbs_tx_en_q;
  assign cfg_prbs_rx_en         = prbs_rx_en_q;
  assign cfg_retry_en           = retry_en_q;
  assign cfg_credit_en          = credit_en_q;
  assign cfg_mk_period_log2     = mk_period_log2_q;
  assign cfg_lock_good          = lock_good_q;
  assign cfg_lock_bad           = lock_bad_q;
  assign cfg_inj_en             = inj_en_q;
  assign cfg_inj_count          = inj_count_q;
  assign cfg_inj_mode           = inj_mode_q;
  assign cfg_inj_lane           = inj_lane_q;
  assign cfg_inj_period         = inj_period_q;
  assign cfg_inj_seed           = inj_seed_q;
  assign cfg_deg_window         = deg_window_q;
  assign cfg_deg_set            = deg_set_q;
  assign cfg_deg_clr            = deg_clr_q;
  assign cfg_llr_ack_frames     = llr_ack_frames_q;
  assign cfg_llr_ack_time       = llr_ack_time_q;
  assign cfg_llr_replay_timeout = llr_replay_q;
  assign cfg_llr_nack_resend    = llr_nack_q;
  assign cfg_llr_refresh        = llr_refresh_q;
  assign cfg_cbf_deadline       = cbf_deadline_q;
  assign time_now               = time_value;
  assign time_incr              = time_incr_q;

  generate
    for (s = 0; s < CLASSES; s = s + 1) begin : g_buf
      assign cfg_cbf_tx_buf[s*BUF_W+:BUF_W] = cbf_tx_buf_q[s];
      assign cfg_cbf_rx_buf[s*BUF_W+:BUF_W] = cbf_rx_buf_q[s];
    end
  endgenerate

endmodule
