// Register block control registers

module bd_csr_ctrl (
    clk,
    rst_n,
    bd_csr_addr,
    bd_csr_wr_en,
    bd_csr_wdata_s1,
    bd_csr_wmask,
    bd_csr_ctrl_hit,
    bd_csr_ctrl_rdata,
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
    time_incr,
    time_load_value,
    irq_enable
);

  // Include the map constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CLASSES = BD_REG_CBF_TX_BUF_NUM;
  localparam integer BUF_W = BD_CBF_TX_BUF_UNITS_W;
  localparam integer WORD_W = BD_APB_DATA_W;
  localparam integer ADDR_W = BD_APB_ADDR_W;
  localparam integer IRQ_W = BD_IRQ_W;
  localparam integer MK_W = BD_LANE_CFG_MK_PERIOD_LOG2_W;
  localparam integer LOCK_W = BD_LANE_CFG_LOCK_GOOD_W;

  input wire clk;
  input wire rst_n;

  // Access in decode
  input wire [ADDR_W-1:0] bd_csr_addr;
  input wire bd_csr_wr_en;
  input wire [WORD_W-1:0] bd_csr_wdata_s1;
  input wire [WORD_W-1:0] bd_csr_wmask;
  output reg bd_csr_ctrl_hit;
  output reg [WORD_W-1:0] bd_csr_ctrl_rdata;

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

  // Time counter and interrupt settings
  output wire [BD_TIME_INCR_VALUE_W-1:0] time_incr;
  output wire [BD_TIME_W-1:0] time_load_value;
  output wire [IRQ_W-1:0] irq_enable;

  // The reset marker period is the product one, which is also the longest
  localparam [MK_W-1:0] MK_LOG2_MAX = BD_LANE_CFG_MK_PERIOD_LOG2_RESET;
  localparam [LOCK_W-1:0] LOCK_MIN = 1;

  // Merge a write under the byte strobes
  function automatic [WORD_W-1:0] bd_csr_merge;
    input [WORD_W-1:0] current;
    input [WORD_W-1:0] data;
    input [WORD_W-1:0] mask;
    begin
      bd_csr_merge = (current & ~mask) | (data & mask);
    end
  endfunction

  // Decode the buffer size tables
  localparam integer BUF_LSB = BD_REG_CBF_TX_BUF_IDX_LSB;
  localparam integer BUF_IDX_W = BD_REG_CBF_TX_BUF_IDX_W;
  localparam integer BUF_BLOCK = BUF_LSB + BUF_IDX_W;

  wire                 bd_csr_tx_buf_hit;
  wire                 bd_csr_rx_buf_hit;
  wire [BUF_IDX_W-1:0] bd_csr_buf_idx;

  assign bd_csr_buf_idx = bd_csr_addr[BUF_LSB+:BUF_IDX_W];
  assign bd_csr_tx_buf_hit =
      bd_csr_addr[ADDR_W-1:BUF_BLOCK] == BD_REG_CBF_TX_BUF[ADDR_W-1:BUF_BLOCK];
  assign bd_csr_rx_buf_hit =
      bd_csr_addr[ADDR_W-1:BUF_BLOCK] == BD_REG_CBF_RX_BUF[ADDR_W-1:BUF_BLOCK];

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
  reg [                       BUF_W-1:0] cbf_tx_buf_q     [0:CLASSES-1];
  reg [                       BUF_W-1:0] cbf_rx_buf_q     [0:CLASSES-1];
  reg [        BD_TIME_INCR_VALUE_W-1:0] time_incr_q;
  reg [       BD_TIME_LOAD0_VALUE_W-1:0] time_load0_q;
  reg [       BD_TIME_LOAD1_VALUE_W-1:0] time_load1_q;
  reg [       BD_TIME_LOAD2_VALUE_W-1:0] time_load2_q;
  reg [                       IRQ_W-1:0] irq_enable_q;

  // Build word views of the registers
  reg [                      WORD_W-1:0] ctrl_word;
  reg [                      WORD_W-1:0] lane_cfg_word;
  reg [                      WORD_W-1:0] inj_ctrl_word;
  reg [                      WORD_W-1:0] deg_thresh_word;
  reg [                      WORD_W-1:0] llr_ack_word;

  always @(*) begin
    ctrl_word = {WORD_W{1'b0}};
    ctrl_word[BD_CTRL_BYPASS_LSB] = bypass_q;
    ctrl_word[BD_CTRL_FAULT_EN_LSB] = fault_en_q;
    ctrl_word[BD_CTRL_PRBS_TX_EN_LSB] = prbs_tx_en_q;
    ctrl_word[BD_CTRL_PRBS_RX_EN_LSB] = prbs_rx_en_q;
    ctrl_word[BD_CTRL_RETRY_EN_LSB] = retry_en_q;
    ctrl_word[BD_CTRL_CREDIT_EN_LSB] = credit_en_q;

    lane_cfg_word = {WORD_W{1'b0}};
    lane_cfg_word[BD_LANE_CFG_MK_PERIOD_LOG2_LSB+:MK_W] = mk_period_log2_q;
    lane_cfg_word[BD_LANE_CFG_LOCK_GOOD_LSB+:BD_LANE_CFG_LOCK_GOOD_W] = lock_good_q;
    lane_cfg_word[BD_LANE_CFG_LOCK_BAD_LSB+:BD_LANE_CFG_LOCK_BAD_W] = lock_bad_q;

    inj_ctrl_word = {WORD_W{1'b0}};
    inj_ctrl_word[BD_INJ_CTRL_EN_LSB] = inj_en_q;
    inj_ctrl_word[BD_INJ_CTRL_COUNT_LSB+:BD_INJ_CTRL_COUNT_W] = inj_count_q;
    inj_ctrl_word[BD_INJ_CTRL_MODE_LSB+:BD_INJ_CTRL_MODE_W] = inj_mode_q;
    inj_ctrl_word[BD_INJ_CTRL_LANE_LSB+:BD_INJ_CTRL_LANE_W] = inj_lane_q;

    deg_thresh_word = {WORD_W{1'b0}};
    deg_thresh_word[BD_DEG_THRESH_SET_LSB+:BD_DEG_THRESH_SET_W] = deg_set_q;
    deg_thresh_word[BD_DEG_THRESH_CLR_LSB+:BD_DEG_THRESH_CLR_W] = deg_clr_q;

    llr_ack_word = {WORD_W{1'b0}};
    llr_ack_word[BD_LLR_ACK_FRAMES_LSB+:BD_LLR_ACK_FRAMES_W] = llr_ack_frames_q;
    llr_ack_word[BD_LLR_ACK_TIME_LSB+:BD_LLR_ACK_TIME_W] = llr_ack_time_q;
  end

  // Read the addressed register
  always @(*) begin
    bd_csr_ctrl_rdata = {WORD_W{1'b0}};
    bd_csr_ctrl_hit   = 1'b1;
    if (bd_csr_tx_buf_hit || bd_csr_rx_buf_hit) begin
      bd_csr_ctrl_rdata = {
        {(WORD_W - BUF_W) {1'b0}},
        bd_csr_rx_buf_hit ? cbf_rx_buf_q[bd_csr_buf_idx] : cbf_tx_buf_q[bd_csr_buf_idx]
      };
    end else begin
      case (bd_csr_addr)
        BD_REG_SCRATCH: bd_csr_ctrl_rdata = scratch_q;
        BD_REG_CTRL: bd_csr_ctrl_rdata = ctrl_word;
        BD_REG_LANE_CFG: bd_csr_ctrl_rdata = lane_cfg_word;
        BD_REG_INJ_CTRL: bd_csr_ctrl_rdata = inj_ctrl_word;
        BD_REG_INJ_PERIOD:
        bd_csr_ctrl_rdata = {{(WORD_W - BD_INJ_PERIOD_VALUE_W) {1'b0}}, inj_period_q};
        BD_REG_INJ_SEED: bd_csr_ctrl_rdata = {{(WORD_W - BD_INJ_SEED_VALUE_W) {1'b0}}, inj_seed_q};
        BD_REG_DEG_WINDOW: bd_csr_ctrl_rdata = deg_window_q;
        BD_REG_DEG_THRESH: bd_csr_ctrl_rdata = deg_thresh_word;
        BD_REG_LLR_ACK: bd_csr_ctrl_rdata = llr_ack_word;
        BD_REG_LLR_REPLAY:
        bd_csr_ctrl_rdata = {{(WORD_W - BD_LLR_REPLAY_TIMEOUT_W) {1'b0}}, llr_replay_q};
        BD_REG_LLR_NACK: bd_csr_ctrl_rdata = {{(WORD_W - BD_LLR_NACK_RESEND_W) {1'b0}}, llr_nack_q};
        BD_REG_LLR_REFRESH:
        bd_csr_ctrl_rdata = {{(WORD_W - BD_LLR_REFRESH_TIME_W) {1'b0}}, llr_refresh_q};
        BD_REG_CBF_DEADLINE:
        bd_csr_ctrl_rdata = {{(WORD_W - BD_CBF_DEADLINE_TIME_W) {1'b0}}, cbf_deadline_q};
        BD_REG_TIME_INCR: bd_csr_ctrl_rdata = time_incr_q;
        BD_REG_TIME_LOAD0: bd_csr_ctrl_rdata = time_load0_q;
        BD_REG_TIME_LOAD1: bd_csr_ctrl_rdata = time_load1_q;
        BD_REG_TIME_LOAD2:
        bd_csr_ctrl_rdata = {{(WORD_W - BD_TIME_LOAD2_VALUE_W) {1'b0}}, time_load2_q};
        BD_REG_TIME_CMD: bd_csr_ctrl_rdata = {WORD_W{1'b0}};
        BD_REG_IRQ_ENABLE: bd_csr_ctrl_rdata = {{(WORD_W - IRQ_W) {1'b0}}, irq_enable_q};
        default: bd_csr_ctrl_hit = 1'b0;
      endcase
    end
  end

  // Merge into the read view of the addressed register
  wire [                      WORD_W-1:0] wr_buf;
  wire [BD_LANE_CFG_MK_PERIOD_LOG2_W-1:0] wr_mk_period_log2;
  wire [     BD_LANE_CFG_LOCK_GOOD_W-1:0] wr_lock_good;
  wire [      BD_LANE_CFG_LOCK_BAD_W-1:0] wr_lock_bad;

  assign wr_buf = bd_csr_merge(bd_csr_ctrl_rdata, bd_csr_wdata_s1, bd_csr_wmask);

  // Clamp the marker period to 2..13 and the lock counts to at least 1
  wire [  MK_W-1:0] wr_mk = wr_buf[BD_LANE_CFG_MK_PERIOD_LOG2_LSB+:MK_W];
  wire [LOCK_W-1:0] wr_good = wr_buf[BD_LANE_CFG_LOCK_GOOD_LSB+:LOCK_W];
  wire [LOCK_W-1:0] wr_bad = wr_buf[BD_LANE_CFG_LOCK_BAD_LSB+:LOCK_W];

  assign wr_mk_period_log2 = (wr_mk < BD_MK_PERIOD_LOG2_MIN) ? BD_MK_PERIOD_LOG2_MIN :
      (wr_mk > MK_LOG2_MAX) ? MK_LOG2_MAX : wr_mk;
  assign wr_lock_good = (wr_good == {LOCK_W{1'b0}}) ? LOCK_MIN : wr_good;
  assign wr_lock_bad = (wr_bad == {LOCK_W{1'b0}}) ? LOCK_MIN : wr_bad;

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
        BD_REG_SCRATCH: scratch_q <= wr_buf;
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
        BD_REG_INJ_PERIOD: inj_period_q <= wr_buf[BD_INJ_PERIOD_VALUE_LSB+:BD_INJ_PERIOD_VALUE_W];
        BD_REG_INJ_SEED: inj_seed_q <= wr_buf[BD_INJ_SEED_VALUE_LSB+:BD_INJ_SEED_VALUE_W];
        BD_REG_DEG_WINDOW: deg_window_q <= wr_buf;
        BD_REG_DEG_THRESH: begin
          deg_set_q <= wr_buf[BD_DEG_THRESH_SET_LSB+:BD_DEG_THRESH_SET_W];
          deg_clr_q <= wr_buf[BD_DEG_THRESH_CLR_LSB+:BD_DEG_THRESH_CLR_W];
        end
        BD_REG_LLR_ACK: begin
          llr_ack_frames_q <= wr_buf[BD_LLR_ACK_FRAMES_LSB+:BD_LLR_ACK_FRAMES_W];
          llr_ack_time_q   <= wr_buf[BD_LLR_ACK_TIME_LSB+:BD_LLR_ACK_TIME_W];
        end
        BD_REG_LLR_REPLAY:
        llr_replay_q <= wr_buf[BD_LLR_REPLAY_TIMEOUT_LSB+:BD_LLR_REPLAY_TIMEOUT_W];
        BD_REG_LLR_NACK: llr_nack_q <= wr_buf[BD_LLR_NACK_RESEND_LSB+:BD_LLR_NACK_RESEND_W];
        BD_REG_LLR_REFRESH: llr_refresh_q <= wr_buf[BD_LLR_REFRESH_TIME_LSB+:BD_LLR_REFRESH_TIME_W];
        BD_REG_CBF_DEADLINE:
        cbf_deadline_q <= wr_buf[BD_CBF_DEADLINE_TIME_LSB+:BD_CBF_DEADLINE_TIME_W];
        BD_REG_TIME_INCR: time_incr_q <= wr_buf;
        BD_REG_TIME_LOAD0: time_load0_q <= wr_buf;
        BD_REG_TIME_LOAD1: time_load1_q <= wr_buf;
        BD_REG_TIME_LOAD2: time_load2_q <= wr_buf[BD_TIME_LOAD2_VALUE_LSB+:BD_TIME_LOAD2_VALUE_W];
        BD_REG_IRQ_ENABLE: irq_enable_q <= wr_buf[IRQ_W-1:0];
        default: begin
          if (bd_csr_tx_buf_hit) begin
            cbf_tx_buf_q[bd_csr_buf_idx] <= wr_buf[BD_CBF_TX_BUF_UNITS_LSB+:BUF_W];
          end
          if (bd_csr_rx_buf_hit) begin
            cbf_rx_buf_q[bd_csr_buf_idx] <= wr_buf[BD_CBF_RX_BUF_UNITS_LSB+:BUF_W];
          end
        end
      endcase
    end
  end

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
  assign time_incr              = time_incr_q;
  assign time_load_value        = {time_load2_q, time_load1_q, time_load0_q};
  assign irq_enable             = irq_enable_q;

  genvar s;
  generate
    for (s = 0; s < CLASSES; s = s + 1) begin : g_buf
      assign cfg_cbf_tx_buf[s*BUF_W+:BUF_W] = cbf_tx_buf_q[s];
      assign cfg_cbf_rx_buf[s*BUF_W+:BUF_W] = cbf_rx_buf_q[s];
    end
  endgenerate

endmodule
