// Baudette-PCS port

module bd_port (
    clk_core,
    rst_core_n,
    clk_rx,
    rst_rx_n,
    lane_tx,
    lane_rx,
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
    tx_credit_ok,
    rx_valid,
    rx_data,
    rx_sop,
    rx_eop,
    rx_empty,
    rx_class,
    rx_status,
    rx_ts_valid,
    rx_ts_seg,
    rx_ts_time,
    rx_ts_replay,
    txts_valid,
    txts_tag,
    txts_time,
    txts_replay,
    cr_release_valid,
    cr_release_class,
    cr_release_units,
    cr_drained,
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
    irq
);

  // Shared constants; not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_regs.vh"
  `include "bd_lane.vh"
  `include "bd_mtx.vh"
  `include "bd_mrx.vh"
  `include "bd_cbf.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Solver constants at the line width
  localparam integer SYMS = BD_LINE_SYMS;
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_fkes.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Clocks and resets
  input wire clk_core;
  input wire rst_core_n;
  input wire clk_rx;
  input wire rst_rx_n;

  // Lanes
  output wire [BD_LINE_W-1:0] lane_tx;
  input wire [BD_LINE_W-1:0] lane_rx;

  // Client TX bus
  input wire tx_valid;
  output wire tx_ready;
  input wire [BD_WORDS_W-1:0] tx_data;
  input wire [BD_MTX_SEGS-1:0] tx_sop;
  input wire [BD_MTX_SEGS-1:0] tx_eop;
  input wire [BD_MTX_SEGS-1:0] tx_err;
  input wire [BD_MTX_EMPTY_W-1:0] tx_empty;
  input wire [BD_MTX_CLASSES_W-1:0] tx_class;
  input wire [BD_MTX_SEGS-1:0] tx_ts_req;
  input wire [BD_MTX_TAGS_W-1:0] tx_ts_tag;
  output wire [BD_CLASSES-1:0] tx_credit_ok;

  // Client RX bus
  output wire rx_valid;
  output wire [BD_WORDS_W-1:0] rx_data;
  output wire [BD_MRX_SEGS-1:0] rx_sop;
  output wire [BD_MRX_SEGS-1:0] rx_eop;
  output wire [BD_MRX_SEGS*BD_MRX_EMPTY_W-1:0] rx_empty;
  output wire [BD_MRX_SEGS*BD_CLASS_W-1:0] rx_class;
  output wire [BD_MRX_SEGS*BD_MRX_STATUS_W-1:0] rx_status;
  output wire [BD_MRX_STAMPS-1:0] rx_ts_valid;
  output wire [BD_MRX_STAMPS*BD_MRX_SEG_IDX_W-1:0] rx_ts_seg;
  output wire [BD_MRX_STAMPS*BD_TIME_W-1:0] rx_ts_time;
  output wire [BD_MRX_STAMPS*BD_REPLAY_W-1:0] rx_ts_replay;

  // TX time stamps
  output wire txts_valid;
  output wire [BD_MTX_TAG_W-1:0] txts_tag;
  output wire [BD_MTX_TIME_W-1:0] txts_time;
  output wire [BD_REPLAY_W-1:0] txts_replay;

  // Credit release
  input wire cr_release_valid;
  input wire [BD_CLASS_W-1:0] cr_release_class;
  input wire [BD_CBF_RELEASE_W-1:0] cr_release_units;
  input wire [BD_CLASSES-1:0] cr_drained;

  // APB4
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

  // Reset synchronizers
  wire rst_core_sync_n;
  wire rst_core_first;
  wire rst_rx_sync_n;

  // No RX-domain logic acts in the first cycle out of its reset
  /* verilator lint_off UNUSEDSIGNAL */
  wire rst_rx_first;
  /* verilator lint_on UNUSEDSIGNAL */

  bd_sync_reset u_rst_core (
      .clk      (clk_core),
      .rst_in_n (rst_core_n),
      .rst_out_n(rst_core_sync_n),
      .first_out(rst_core_first)
  );

  bd_sync_reset u_rst_rx (
      .clk      (clk_rx),
      .rst_in_n (rst_rx_n),
      .rst_out_n(rst_rx_sync_n),
      .first_out(rst_rx_first)
  );

  // Core-domain configuration from the register block
  wire                                                   cfg_bypass;
  wire                                                   cfg_fault_en;
  wire                                                   cfg_prbs_tx_en;
  wire                                                   cfg_prbs_rx_en;
  wire                                                   cfg_retry_en;
  wire                                                   cfg_credit_en;
  wire [               BD_LANE_CFG_MK_PERIOD_LOG2_W-1:0] cfg_mk_period_log2;
  wire [                    BD_LANE_CFG_LOCK_GOOD_W-1:0] cfg_lock_good;
  wire [                     BD_LANE_CFG_LOCK_BAD_W-1:0] cfg_lock_bad;
  wire                                                   cfg_inj_en;
  wire [                        BD_INJ_CTRL_COUNT_W-1:0] cfg_inj_count;
  wire [                         BD_INJ_CTRL_MODE_W-1:0] cfg_inj_mode;
  wire [                         BD_INJ_CTRL_LANE_W-1:0] cfg_inj_lane;
  wire [                      BD_INJ_PERIOD_VALUE_W-1:0] cfg_inj_period;
  wire [                        BD_INJ_SEED_VALUE_W-1:0] cfg_inj_seed;
  wire [                      BD_DEG_WINDOW_VALUE_W-1:0] cfg_deg_window;
  wire [                        BD_DEG_THRESH_SET_W-1:0] cfg_deg_set;
  wire [                        BD_DEG_THRESH_CLR_W-1:0] cfg_deg_clr;
  wire [                        BD_LLR_ACK_FRAMES_W-1:0] cfg_llr_ack_frames;
  wire [                          BD_LLR_ACK_TIME_W-1:0] cfg_llr_ack_time;
  wire [                    BD_LLR_REPLAY_TIMEOUT_W-1:0] cfg_llr_replay_timeout;
  wire [                       BD_LLR_NACK_RESEND_W-1:0] cfg_llr_nack_resend;
  wire [                      BD_LLR_REFRESH_TIME_W-1:0] cfg_llr_refresh;
  wire [                     BD_CBF_DEADLINE_TIME_W-1:0] cfg_cbf_deadline;
  wire [BD_REG_CBF_TX_BUF_NUM*BD_CBF_TX_BUF_UNITS_W-1:0] cfg_cbf_tx_buf;
  wire [BD_REG_CBF_RX_BUF_NUM*BD_CBF_RX_BUF_UNITS_W-1:0] cfg_cbf_rx_buf;
  wire [                                  BD_TIME_W-1:0] time_now;
  wire [                       BD_TIME_INCR_VALUE_W-1:0] time_incr;

  // RX-domain copies of the configuration
  localparam integer RX_CFG_W = BD_CTRL_PRBS_RX_EN_W + BD_LANE_CFG_LOCK_BAD_W +
      BD_LANE_CFG_LOCK_GOOD_W + BD_LANE_CFG_MK_PERIOD_LOG2_W + BD_DEG_THRESH_CLR_W +
      BD_DEG_THRESH_SET_W + BD_DEG_WINDOW_VALUE_W + BD_CTRL_BYPASS_W;
  localparam [RX_CFG_W-1:0] RX_CFG_RESET = {
    BD_CTRL_PRBS_RX_EN_RESET,
    BD_LANE_CFG_LOCK_BAD_RESET,
    BD_LANE_CFG_LOCK_GOOD_RESET,
    BD_LANE_CFG_MK_PERIOD_LOG2_RESET,
    BD_DEG_THRESH_CLR_RESET,
    BD_DEG_THRESH_SET_RESET,
    BD_DEG_WINDOW_VALUE_RESET,
    BD_CTRL_BYPASS_RESET
  };
  wire [                    RX_CFG_W-1:0] cfg_rx_core;
  wire [                    RX_CFG_W-1:0] bd_cdc_cfg_rx;
  wire                                    cfg_rx_bypass;
  wire [       BD_DEG_WINDOW_VALUE_W-1:0] cfg_rx_deg_window;
  wire [         BD_DEG_THRESH_SET_W-1:0] cfg_rx_deg_set;
  wire [         BD_DEG_THRESH_CLR_W-1:0] cfg_rx_deg_clr;
  wire [BD_LANE_CFG_MK_PERIOD_LOG2_W-1:0] cfg_rx_mk_period_log2;
  wire [     BD_LANE_CFG_LOCK_GOOD_W-1:0] cfg_rx_lock_good;
  wire [      BD_LANE_CFG_LOCK_BAD_W-1:0] cfg_rx_lock_bad;
  wire                                    cfg_rx_prbs_rx_en;

  assign cfg_rx_core = {
    cfg_prbs_rx_en,
    cfg_lock_bad,
    cfg_lock_good,
    cfg_mk_period_log2,
    cfg_deg_clr,
    cfg_deg_set,
    cfg_deg_window,
    cfg_bypass
  };

  assign {
    cfg_rx_prbs_rx_en,
    cfg_rx_lock_bad,
    cfg_rx_lock_good,
    cfg_rx_mk_period_log2,
    cfg_rx_deg_clr,
    cfg_rx_deg_set,
    cfg_rx_deg_window,
    cfg_rx_bypass
  } = bd_cdc_cfg_rx;

  // TX request loop and beats
  wire                                        bd_fenc_req;
  wire                                        bd_fenc_req_first;
  wire [                       BD_LINE_W-1:0] bd_fenc_sym;
  wire                                        bd_fenc_cw_start;
  wire [                BD_LANE_CW_OFF_W-1:0] bd_fenc_cw_off;
  wire                                        bd_fenc_cw_marker;
  wire [                   BD_MTX_FIRE_W-1:0] bd_fenc_ts_fire;
  wire                                        bd_lane_req;
  wire                                        bd_lane_req_reseed;
  wire                                        bd_lane_mk_debt;
  wire [                       BD_BEAT_W-1:0] bd_lane_tx_beat;
  wire                                        bd_lane_tx_beat_valid;
  wire                                        bd_lane_tx_beat_marker;
  wire [              BD_BLOCKS_PER_BEAT-1:0] bd_lane_tx_beat_mark;
  wire [                BD_LANE_INJ_EV_W-1:0] bd_lane_ev_inj_sym;
  wire                                        bd_pcs_req;
  wire                                        bd_pcs_slot_req;
  wire                                        bd_pcs_slot_notice;
  wire                                        bd_pcs_ev_cut;
  wire                                        bd_pcs_msg_ready;
  wire                                        bd_pcs_msg_wait;
  wire                                        bd_mtx_slot_owed;
  wire [                       BD_BEAT_W-1:0] bd_pcs_tx_beat;
  wire [              BD_BLOCKS_PER_BEAT-1:0] bd_pcs_tx_beat_mark;
  wire [            BD_EVS_TX_MSG_SENT_W-1:0] bd_pcs_ev_msg_sent;
  /* verilator lint_off UNUSEDSIGNAL */  // pcs times each beat from its own request
  wire                                        bd_mtx_beat_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                      BD_WORDS_W-1:0] bd_mtx_beat;
  wire [               BD_WORDS_PER_BEAT-1:0] bd_mtx_beat_ctrl;
  wire [              BD_BLOCKS_PER_BEAT-1:0] bd_mtx_beat_mark;

  // RX line and decoder
  wire [                       BD_LINE_W-1:0] bd_lane_rx_sym;
  wire                                        bd_lane_rx_valid;
  wire                                        bd_lane_rx_cw_start;
  wire [                BD_LANE_CW_OFF_W-1:0] bd_lane_rx_cw_off;
  wire                                        bd_lane_rx_cw_marker;
  wire [      BD_LANES*BD_LANE_STAMP_W-1:0] bd_lane_rx_stamp_shift;
  wire [                        BD_LANES-1:0] bd_lane_rx_lock;
  wire                                        bd_lane_rx_align;
  wire [           BD_LANES*BD_LANE_ID_W-1:0] bd_lane_rx_map;
  wire [                  BD_LANE_SKEW_W-1:0] bd_lane_rx_skew;
  wire                                        bd_lane_rx_skew_err;
  wire [                        BD_LANES-1:0] bd_lane_ev_bad_mk;
  wire [                        BD_LANES-1:0] bd_lane_ev_bip_err;
  wire [      BD_LANES*BD_LANE_PRBS_EV_W-1:0] bd_lane_ev_prbs_err;
  wire [                        BD_LANES-1:0] bd_lane_prbs_lock;
  wire                                        bd_fsyn_syn_valid;
  wire [            BD_PAR_SYMS*BD_SYM_W-1:0] bd_fsyn_syn;
  wire                                        bd_fsyn_syn_nz;
  wire                                        bd_fsyn_syn_marker;
  wire [                       BD_LINE_W-1:0] bd_fsyn_raw_sym;
  wire                                        bd_fsyn_raw_valid;
  wire                                        bd_fsyn_raw_cw_start;
  wire [                BD_LANE_CW_OFF_W-1:0] bd_fsyn_raw_cw_off;
  wire                                        bd_fsyn_raw_cw_marker;
  wire [                       BD_LINE_W-1:0] bd_fsyn_dly_sym;
  wire                                        bd_fsyn_dly_valid;
  wire                                        bd_fsyn_dly_cw_start;
  wire [                BD_LANE_CW_OFF_W-1:0] bd_fsyn_dly_cw_off;
  wire                                        bd_fsyn_dly_cw_marker;
  wire                                        bd_fkes_valid;
  wire [                BD_FKES_LAMBDA_W-1:0] bd_fkes_lambda;
  wire [                 BD_FKES_OMEGA_W-1:0] bd_fkes_omega;
  wire [                   BD_FKES_DEG_W-1:0] bd_fkes_deg;
  wire                                        bd_fkes_fail;
  wire [                       BD_BEAT_W-1:0] bd_fcor_beat;
  wire                                        bd_fcor_beat_valid;
  wire                                        bd_fcor_beat_poison;
  wire                                        bd_fcor_beat_first;
  wire                                        bd_fcor_beat_reseed;
  wire                                        bd_fcor_beat_byp;
  wire [ BD_BLOCKS_PER_BEAT*BD_MRX_AGE_W-1:0] bd_fcor_beat_age;
  wire                                        bd_fcor_mk_valid;
  wire [                        BD_LANES-1:0] bd_fcor_mk_good;
  wire                                        bd_fcor_uncorr;
  wire                                        bd_fcor_byp_valid;
  wire                                        bd_fcor_byp_bad;
  wire                                        bd_fcor_ev_corr_cw;
  wire                                        bd_fcor_ev_uncorr_cw;
  wire [         BD_RXCNT_CORR_SYM_INC_W-1:0] bd_fcor_ev_corr_sym;
  wire [BD_LANES*BD_RXCNT_LANE_SYM_INC_W-1:0] bd_fcor_ev_lane_sym;
  wire                                        bd_fcor_deg_alarm;

  // RX PCS and crossing
  wire [                      BD_WORDS_W-1:0] bd_pcs_rx_words;
  wire [               BD_WORDS_PER_BEAT-1:0] bd_pcs_rx_ctrl;
  wire [              BD_BLOCKS_PER_BEAT-1:0] bd_pcs_rx_poison;
  wire                                        bd_pcs_rx_valid;
  wire                                        bd_pcs_rx_first;
  wire                                        bd_pcs_rx_byp;
  wire                                        bd_pcs_rx_idle;
  wire [ BD_BLOCKS_PER_BEAT*BD_MRX_AGE_W-1:0] bd_pcs_rx_age;
  wire                                        bd_pcs_rx_local_fault;
  wire                                        bd_pcs_rx_remote_fault;
  wire                                        bd_pcs_snoop_valid;
  wire [                        BD_MSG_W-1:0] bd_pcs_snoop_msg;
  wire [    BD_RXCNT_INVALID_BLOCK_INC_W-1:0] bd_pcs_ev_bad_block;
  wire [         BD_RXCNT_MSG_DROP_INC_W-1:0] bd_pcs_ev_msg_drop;
  wire [                      BD_WORDS_W-1:0] bd_cdc_words;
  wire [               BD_WORDS_PER_BEAT-1:0] bd_cdc_ctrl;
  wire [              BD_BLOCKS_PER_BEAT-1:0] bd_cdc_poison;
  wire                                        bd_cdc_valid;
  wire                                        bd_cdc_first;
  wire                                        bd_cdc_byp;
  wire [ BD_BLOCKS_PER_BEAT*BD_MRX_AGE_W-1:0] bd_cdc_age;
  wire                                        bd_cdc_verdict_valid;
  wire                                        bd_cdc_verdict_bad;
  wire                                        bd_cdc_nack_valid;
  wire [                        BD_MSG_W-1:0] bd_cdc_nack_msg;
  wire                                        bd_cdc_uncorr;
  wire                                        bd_cdc_local_fault;
  wire                                        bd_cdc_remote_fault;
  wire                                        bd_cdc_link_up;
  /* verilator lint_off UNUSEDSIGNAL */  // the register block reads the copy itself
  wire                                        bd_cdc_rxcnt_fresh;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                        bd_cdc_ovf;
  wire                                        bd_cdc_unf;
  wire                                        bd_cdc_msg_ovf;
  wire                                        bd_cdc_ev_delete;
  wire                                        bd_cdc_ev_insert;

  // RX status carried to the core domain
  localparam integer RX_STAT_W = BD_LINK_STATUS_DEG_ALARM_W + BD_LANE_STATUS_PRBS_LOCK_W +
      BD_LANE_STATUS_SKEW_ERR_W + BD_LANE_STATUS_SKEW_W + BD_LANE_MAP_MAP_W +
      BD_LANE_STATUS_ALIGN_W + BD_LANE_STATUS_LOCK_W;
  wire [                 RX_STAT_W-1:0] rx_status_rx;
  wire [                 RX_STAT_W-1:0] bd_cdc_status;
  wire [     BD_LANE_STATUS_LOCK_W-1:0] bd_cdc_rx_lock;
  wire                                  bd_cdc_rx_align;
  wire [         BD_LANE_MAP_MAP_W-1:0] bd_cdc_rx_map;
  wire [     BD_LANE_STATUS_SKEW_W-1:0] bd_cdc_rx_skew;
  wire                                  bd_cdc_rx_skew_err;
  wire [BD_LANE_STATUS_PRBS_LOCK_W-1:0] bd_cdc_prbs_lock;
  wire                                  bd_cdc_deg_alarm;

  assign rx_status_rx = {
    bd_fcor_deg_alarm,
    bd_lane_prbs_lock,
    bd_lane_rx_skew_err,
    bd_lane_rx_skew,
    bd_lane_rx_map,
    bd_lane_rx_align,
    bd_lane_rx_lock
  };

  assign {
    bd_cdc_deg_alarm,
    bd_cdc_prbs_lock,
    bd_cdc_rx_skew_err,
    bd_cdc_rx_skew,
    bd_cdc_rx_map,
    bd_cdc_rx_align,
    bd_cdc_rx_lock
  } = bd_cdc_status;

  // RX event counts in the order of the RX counter registers
  localparam integer RX_EV_W = BD_RXCNT_INC_W;
  localparam integer RX_FLAG_PAD = RX_EV_W - 1;
  wire [BD_RXCNT_NUM*RX_EV_W-1:0] rx_events;
  wire [BD_RXCNT_NUM*BD_RXCNT_W-1:0] bd_cdc_rxcnt;

  genvar lane;
  generate
    for (lane = 0; lane < BD_LANES; lane = lane + 1) begin : g_rx_events
      assign rx_events[(BD_RXCNT_BAD_MK+lane)*RX_EV_W+:RX_EV_W] = {{RX_FLAG_PAD{1'b0}}, bd_lane_ev_bad_mk[lane]};
      assign rx_events[(BD_RXCNT_BIP_ERR+lane)*RX_EV_W+:RX_EV_W] = {{RX_FLAG_PAD{1'b0}}, bd_lane_ev_bip_err[lane]};
      assign rx_events[(BD_RXCNT_PRBS_ERR+lane)*RX_EV_W+:RX_EV_W] = bd_lane_ev_prbs_err[lane*BD_LANE_PRBS_EV_W+:BD_LANE_PRBS_EV_W];
      assign rx_events[(BD_RXCNT_LANE_SYM+lane)*RX_EV_W+:RX_EV_W] = {
        {(RX_EV_W - BD_RXCNT_LANE_SYM_INC_W) {1'b0}},
        bd_fcor_ev_lane_sym[lane*BD_RXCNT_LANE_SYM_INC_W+:BD_RXCNT_LANE_SYM_INC_W]
      };
    end
  endgenerate

  assign rx_events[BD_RXCNT_CORR_CW*RX_EV_W+:RX_EV_W] = {{RX_FLAG_PAD{1'b0}}, bd_fcor_ev_corr_cw};
  assign rx_events[BD_RXCNT_UNCORR_CW*RX_EV_W+:RX_EV_W] = {{RX_FLAG_PAD{1'b0}}, bd_fcor_ev_uncorr_cw};
  assign rx_events[BD_RXCNT_CORR_SYM*RX_EV_W+:RX_EV_W] = {
    {(RX_EV_W - BD_RXCNT_CORR_SYM_INC_W) {1'b0}}, bd_fcor_ev_corr_sym
  };
  assign rx_events[BD_RXCNT_INVALID_BLOCK*RX_EV_W+:RX_EV_W] = {
    {(RX_EV_W - BD_RXCNT_INVALID_BLOCK_INC_W) {1'b0}}, bd_pcs_ev_bad_block
  };
  assign rx_events[BD_RXCNT_MSG_DROP*RX_EV_W+:RX_EV_W] = {
    {(RX_EV_W - BD_RXCNT_MSG_DROP_INC_W) {1'b0}}, bd_pcs_ev_msg_drop
  };
  assign rx_events[BD_RXCNT_MK_CW*RX_EV_W+:RX_EV_W] = {
    {RX_FLAG_PAD{1'b0}}, bd_fsyn_syn_valid & bd_fsyn_syn_marker
  };
  assign rx_events[BD_RXCNT_CDC_DELETE*RX_EV_W+:RX_EV_W] = {{RX_FLAG_PAD{1'b0}}, bd_cdc_ev_delete};

  // MAC statistics events
  wire [          BD_MTX_EV_W-1:0] bd_mtx_ev_frames;
  wire [    BD_MTX_EV_BYTES_W-1:0] bd_mtx_ev_bytes;
  wire [     BD_MTX_EV_BINS_W-1:0] bd_mtx_ev_bins;
  wire [          BD_MTX_EV_W-1:0] bd_mtx_ev_err;
  wire [          BD_MTX_EV_W-1:0] bd_mtx_ev_oversize;
  wire [          BD_MTX_EV_W-1:0] bd_mtx_ev_drop;
  wire [          BD_MTX_EV_W-1:0] bd_mtx_ev_abort;
  wire [        BD_MTX_PAID_W-1:0] bd_mtx_ev_debt_paid;
  wire [      BD_MTX_FILLER_W-1:0] bd_mtx_ev_filler;
  wire                             bd_mtx_ev_ts_lost;

  // Count frames cut on the line by a fault with the MAC's link-down drops
  wire [          BD_MTX_EV_W-1:0] bd_tx_ev_drop = bd_mtx_ev_drop + {{(BD_MTX_EV_W - 1) {1'b0}}, bd_pcs_ev_cut};
  wire [          BD_MRX_EV_W-1:0] bd_mrx_ev_frames;
  wire [    BD_MRX_EV_BYTES_W-1:0] bd_mrx_ev_bytes;
  wire [     BD_MRX_EV_BINS_W-1:0] bd_mrx_ev_bins;
  wire [          BD_MRX_EV_W-1:0] bd_mrx_ev_fcs;
  wire [          BD_MRX_EV_W-1:0] bd_mrx_ev_length;
  wire [          BD_MRX_EV_W-1:0] bd_mrx_ev_poison;
  wire [          BD_MRX_EV_W-1:0] bd_mrx_ev_retry;
  wire [          BD_MRX_EV_W-1:0] bd_mrx_ev_error;
  wire [      BD_MRX_EV_MSG_W-1:0] bd_mrx_ev_msg_drop;
  wire [    BD_MRX_EV_EMPTY_W-1:0] bd_mrx_ev_empty_frame;
  wire                             bd_mrx_ev_verdict_bad;
  wire                             bd_mrx_ev_overflow;
  wire [          BD_MRX_EV_W-1:0] bd_mrx_ev_undersize;
  wire [          BD_MRX_EV_W-1:0] bd_mrx_ev_oversize;

  // The MAC's own frame counts see replays, duplicates and RETRY frames, so the
  // statistics banks take their frames from the client bus taps instead
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_mac_stats = ^{
    bd_mtx_ev_frames,
    bd_mtx_ev_bytes,
    bd_mtx_ev_bins,
    bd_mtx_ev_err,
    bd_mtx_ev_oversize,
    bd_mrx_ev_frames,
    bd_mrx_ev_bytes,
    bd_mrx_ev_bins,
    bd_mrx_ev_fcs,
    bd_mrx_ev_length,
    bd_mrx_ev_poison,
    bd_mrx_ev_retry,
    bd_mrx_ev_error
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Client bus statistics taps
  localparam integer TAP_SEGS = 8;
  localparam integer TAP_STATUS_W = 3;
  localparam integer TAP_FRAME_W = BD_STAT_DROP_LINK_DOWN * BD_EV_CNT_W;
  wire [  TAP_FRAME_W-1:0] bd_csr_tx_frame;
  wire [BD_EV_BYTES_W-1:0] bd_csr_tx_bytes;
  wire [  TAP_FRAME_W-1:0] bd_csr_rx_frame;
  wire [BD_EV_BYTES_W-1:0] bd_csr_rx_bytes;
  wire [  BD_EV_CNT_W-1:0] bd_csr_rx_retry;

  // The TX tap sees no RETRY status
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BD_EV_CNT_W-1:0] bd_csr_tx_retry;
  /* verilator lint_on UNUSEDSIGNAL */

  // MAC receive output into retry, and retry's own signals
  wire                                      bd_mrx_rx_valid;
  wire [                    BD_WORDS_W-1:0] bd_mrx_rx_data;
  wire [                   BD_MRX_SEGS-1:0] bd_mrx_rx_sop;
  wire [                   BD_MRX_SEGS-1:0] bd_mrx_rx_eop;
  wire [    BD_MRX_SEGS*BD_MRX_EMPTY_W-1:0] bd_mrx_rx_empty;
  wire [        BD_MRX_SEGS*BD_CLASS_W-1:0] bd_mrx_rx_class;
  wire [   BD_MRX_SEGS*BD_MRX_STATUS_W-1:0] bd_mrx_rx_status;
  wire [          BD_MRX_SEGS*BD_SEQ_W-1:0] bd_mrx_rx_seq;
  wire [       BD_MRX_SEGS*BD_REPLAY_W-1:0] bd_mrx_rx_replay;
  wire [                 BD_MRX_STAMPS-1:0] bd_mrx_ts_valid;
  wire [BD_MRX_STAMPS*BD_MRX_SEG_IDX_W-1:0] bd_mrx_ts_seg;
  wire [       BD_MRX_STAMPS*BD_TIME_W-1:0] bd_mrx_ts_time;
  wire [            BD_BLOCKS_PER_BEAT-1:0] bd_mrx_msg_valid;
  wire [   BD_BLOCKS_PER_BEAT*BD_MSG_W-1:0] bd_mrx_msg;
  wire                                      bd_mrx_ack_valid;
  wire [                      BD_SEQ_W-1:0] bd_mrx_ack;
  wire [                 BD_MRX_HELD_W-1:0] bd_mrx_held_starts;
  wire                                      bd_mtx_tx_ready;
  wire                                      bd_mtx_tx_empty;
  wire                                      bd_llr_tx_valid;
  wire [                    BD_WORDS_W-1:0] bd_llr_tx_data;
  wire [                   BD_MTX_SEGS-1:0] bd_llr_tx_sop;
  wire [                   BD_MTX_SEGS-1:0] bd_llr_tx_eop;
  wire [                   BD_MTX_SEGS-1:0] bd_llr_tx_err;
  wire [                BD_MTX_EMPTY_W-1:0] bd_llr_tx_empty;
  wire [              BD_MTX_CLASSES_W-1:0] bd_llr_tx_class;
  wire [                   BD_MTX_SEGS-1:0] bd_llr_tx_ts_req;
  wire [                 BD_MTX_TAGS_W-1:0] bd_llr_tx_ts_tag;
  wire                                      bd_llr_tx_link;
  wire [                 BD_MTX_SEQS_W-1:0] bd_llr_seq;
  wire [              BD_MTX_REPLAYS_W-1:0] bd_llr_replay;
  wire                                      bd_llr_abort;
  wire                                      bd_llr_purge;
  wire                                      bd_llr_msg_valid;
  wire [                      BD_MSG_W-1:0] bd_llr_msg_data;
  wire                                      bd_llr_msg_urgent;
  wire                                      bd_llr_msg_nack;
  wire [                      BD_SEQ_W-1:0] bd_llr_ack;
  wire                                      bd_llr_ack_valid;
  wire                                      bd_llr_cr_sent;
  wire [                    BD_CLASS_W-1:0] bd_llr_cr_sent_class;
  wire [                BD_MSG_COUNT_W-1:0] bd_llr_cr_sent_count;
  wire                                      bd_llr_cr_sent_ahead;
  wire                                      bd_llr_refresh;
  wire                                      bd_llr_tx_session_up;
  wire                                      bd_llr_tx_init_done;
  wire                                      bd_llr_rx_init;
  wire                                      bd_llr_rx_reset_mark;
  wire                                      bd_llr_link_drop;

  // Credit flow control to retry
  wire                                      bd_llr_tx_ready;
  wire                                      bd_cbf_tx_valid;
  wire [                    BD_WORDS_W-1:0] bd_cbf_tx_data;
  wire [                   BD_MTX_SEGS-1:0] bd_cbf_tx_sop;
  wire [                   BD_MTX_SEGS-1:0] bd_cbf_tx_eop;
  wire [                   BD_MTX_SEGS-1:0] bd_cbf_tx_err;
  wire [                BD_MTX_EMPTY_W-1:0] bd_cbf_tx_empty;
  wire [              BD_MTX_CLASSES_W-1:0] bd_cbf_tx_class;
  wire [                   BD_MTX_SEGS-1:0] bd_cbf_tx_ts_req;
  wire [                 BD_MTX_TAGS_W-1:0] bd_cbf_tx_ts_tag;
  wire                                      bd_cbf_cr_due;
  wire                                      bd_cbf_cr_urgent;
  wire [                    BD_CLASS_W-1:0] bd_cbf_cr_class;
  wire [                BD_MSG_COUNT_W-1:0] bd_cbf_cr_count;
  wire                                      bd_cbf_cr_ahead;
  wire                                      bd_cbf_hold_init_ack;
  wire [             BD_EVS_CBF_DROP_W-1:0] bd_cbf_ev_drop;
  wire                                      bd_cbf_ev_overflow;
  wire                                      bd_cbf_alarm_overflow;
  wire                                      bd_llr_ev_nack_sent;
  wire                                      bd_llr_ev_nack_taken;
  wire                                      bd_llr_ev_replay;
  wire                                      bd_llr_ev_timeout;
  wire [              BD_EVS_LLR_DUP_W-1:0] bd_llr_ev_dup;
  wire                                      bd_llr_ev_future;
  wire                                      bd_llr_ev_init;
  wire [             BD_EV_LINK_DROP_W-1:0] bd_llr_ev_link_drop;
  wire                                      bd_llr_alarm_timeout;

  // Register block
  bd_csr u_csr (
      .clk                   (clk_core),
      .rst_n                 (rst_core_sync_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .irq                   (irq),
      .bd_cdc_rx_lock        (bd_cdc_rx_lock),
      .bd_cdc_rx_align       (bd_cdc_rx_align),
      .bd_cdc_rx_skew        (bd_cdc_rx_skew),
      .bd_cdc_rx_skew_err    (bd_cdc_rx_skew_err),
      .bd_cdc_rx_map         (bd_cdc_rx_map),
      .bd_cdc_prbs_lock      (bd_cdc_prbs_lock),
      .bd_cdc_local_fault    (bd_cdc_local_fault),
      .bd_cdc_remote_fault   (bd_cdc_remote_fault),
      .bd_cdc_deg_alarm      (bd_cdc_deg_alarm),
      .bd_cdc_uncorr         (bd_cdc_uncorr),
      .bd_cdc_err            (bd_cdc_ovf | bd_cdc_unf | bd_cdc_msg_ovf),
      .bd_cdc_rx_counters    (bd_cdc_rxcnt),
      .bd_csr_tx_frame       (bd_csr_tx_frame),
      .bd_csr_tx_bytes       (bd_csr_tx_bytes),
      .bd_mtx_ev_drop        (bd_tx_ev_drop),
      .bd_csr_rx_frame       (bd_csr_rx_frame),
      .bd_csr_rx_bytes       (bd_csr_rx_bytes),
      .bd_csr_rx_retry       (bd_csr_rx_retry),
      .bd_mtx_ev_abort       (bd_mtx_ev_abort),
      .bd_mtx_ev_debt_paid   (bd_mtx_ev_debt_paid),
      .bd_mtx_ev_filler      (bd_mtx_ev_filler),
      .bd_mtx_ev_ts_lost     (bd_mtx_ev_ts_lost),
      .bd_pcs_ev_msg_sent    (bd_pcs_ev_msg_sent),
      .bd_lane_ev_inj_sym    (bd_lane_ev_inj_sym),
      .bd_mrx_ev_msg_drop    (bd_mrx_ev_msg_drop),
      .bd_mrx_ev_empty_frame (bd_mrx_ev_empty_frame),
      .bd_mrx_ev_verdict_bad (bd_mrx_ev_verdict_bad),
      .bd_mrx_ev_overflow    (bd_mrx_ev_overflow),
      .bd_llr_ev_nack_sent   (bd_llr_ev_nack_sent),
      .bd_llr_ev_nack_taken  (bd_llr_ev_nack_taken),
      .bd_llr_ev_replay      (bd_llr_ev_replay),
      .bd_llr_ev_timeout     (bd_llr_ev_timeout),
      .bd_llr_ev_dup         (bd_llr_ev_dup),
      .bd_llr_ev_future      (bd_llr_ev_future),
      .bd_llr_ev_init        (bd_llr_ev_init),
      .bd_llr_ev_link_drop   (bd_llr_ev_link_drop),
      .bd_cbf_ev_drop        (bd_cbf_ev_drop),
      .bd_cbf_ev_overflow    (bd_cbf_ev_overflow),
      .bd_cdc_ev_insert      (bd_cdc_ev_insert),
      .bd_mrx_ev_undersize   (bd_mrx_ev_undersize),
      .bd_mrx_ev_oversize    (bd_mrx_ev_oversize),
      .bd_llr_alarm_timeout  (bd_llr_alarm_timeout),
      .bd_cbf_alarm_overflow (bd_cbf_alarm_overflow),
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
      .time_now              (time_now),
      .time_incr             (time_incr)
  );

  // Count TX frames as the credit unit hands them to retry, after the low-gate
  // drops and before any replay
  bd_csr_tap #(
      .LINE(1)
  ) u_tx_tap (
      .clk             (clk_core),
      .rst_n           (rst_core_sync_n),
      .tap_valid       (bd_cbf_tx_valid & bd_llr_tx_ready),
      .tap_sop         (bd_cbf_tx_sop),
      .tap_eop         (bd_cbf_tx_eop),
      .tap_err         (bd_cbf_tx_err),
      .tap_empty       (bd_cbf_tx_empty),
      .tap_status      ({(TAP_SEGS * TAP_STATUS_W) {1'b0}}),
      .bd_csr_tap_frame(bd_csr_tx_frame),
      .bd_csr_tap_bytes(bd_csr_tx_bytes),
      .bd_csr_tap_retry(bd_csr_tx_retry)
  );

  // Count RX frames as they are delivered on the client bus
  bd_csr_tap #(
      .LINE(0)
  ) u_rx_tap (
      .clk             (clk_core),
      .rst_n           (rst_core_sync_n),
      .tap_valid       (rx_valid),
      .tap_sop         (rx_sop),
      .tap_eop         (rx_eop),
      .tap_err         ({TAP_SEGS{1'b0}}),
      .tap_empty       (rx_empty),
      .tap_status      (rx_status),
      .bd_csr_tap_frame(bd_csr_rx_frame),
      .bd_csr_tap_bytes(bd_csr_rx_bytes),
      .bd_csr_tap_retry(bd_csr_rx_retry)
  );

  // MAC transmit
  bd_mtx u_mtx (
      .clk                (clk_core),
      .rst_n              (rst_core_sync_n),
      .tx_valid           (bd_llr_tx_valid),
      .tx_ready           (bd_mtx_tx_ready),
      .tx_data            (bd_llr_tx_data),
      .tx_sop             (bd_llr_tx_sop),
      .tx_eop             (bd_llr_tx_eop),
      .tx_err             (bd_llr_tx_err),
      .tx_empty           (bd_llr_tx_empty),
      .tx_class           (bd_llr_tx_class),
      .tx_ts_req          (bd_llr_tx_ts_req),
      .tx_ts_tag          (bd_llr_tx_ts_tag),
      .bd_pcs_req         (bd_pcs_req),
      .bd_pcs_slot_req    (bd_pcs_slot_req),
      .bd_pcs_slot_notice (bd_pcs_slot_notice),
      .bd_lane_mk_debt    (bd_lane_mk_debt),
      .bd_pcs_msg_wait    (bd_pcs_msg_wait),
      .bd_mtx_slot_owed   (bd_mtx_slot_owed),
      .link_up            (bd_cdc_link_up),
      .bd_cdc_remote_fault(bd_cdc_remote_fault),
      .bd_llr_seq         (bd_llr_seq),
      .bd_llr_replay      (bd_llr_replay),
      .bd_llr_tx_link     (bd_llr_tx_link),
      .bd_llr_abort       (bd_llr_abort),
      .bd_llr_purge       (bd_llr_purge),
      .bd_llr_ack         (bd_llr_ack),
      .bd_llr_ack_valid   (bd_llr_ack_valid),
      .time_now           (time_now),
      .bd_fenc_ts_fire    (bd_fenc_ts_fire),
      .bd_mtx_beat_valid  (bd_mtx_beat_valid),
      .bd_mtx_beat        (bd_mtx_beat),
      .bd_mtx_beat_ctrl   (bd_mtx_beat_ctrl),
      .bd_mtx_beat_mark   (bd_mtx_beat_mark),
      .bd_mtx_tx_empty    (bd_mtx_tx_empty),
      .txts_valid         (txts_valid),
      .txts_tag           (txts_tag),
      .txts_time          (txts_time),
      .txts_replay        (txts_replay),
      .bd_mtx_ev_frames   (bd_mtx_ev_frames),
      .bd_mtx_ev_bytes    (bd_mtx_ev_bytes),
      .bd_mtx_ev_bins     (bd_mtx_ev_bins),
      .bd_mtx_ev_err      (bd_mtx_ev_err),
      .bd_mtx_ev_oversize (bd_mtx_ev_oversize),
      .bd_mtx_ev_drop     (bd_mtx_ev_drop),
      .bd_mtx_ev_abort    (bd_mtx_ev_abort),
      .bd_mtx_ev_debt_paid(bd_mtx_ev_debt_paid),
      .bd_mtx_ev_filler   (bd_mtx_ev_filler),
      .bd_mtx_ev_ts_lost  (bd_mtx_ev_ts_lost)
  );

  // PCS, both directions
  bd_pcs u_pcs (
      .clk_core              (clk_core),
      .rst_core_n            (rst_core_sync_n),
      .clk_rx                (clk_rx),
      .rst_rx_n              (rst_rx_sync_n),
      .bd_lane_req           (bd_lane_req),
      .bd_lane_req_reseed    (bd_lane_req_reseed),
      .bd_mtx_beat           (bd_mtx_beat),
      .bd_mtx_beat_ctrl      (bd_mtx_beat_ctrl),
      .bd_mtx_beat_mark      (bd_mtx_beat_mark),
      .msg_valid             (bd_llr_msg_valid),
      .msg_data              (bd_llr_msg_data),
      .msg_urgent            (bd_llr_msg_urgent),
      .msg_nack              (bd_llr_msg_nack),
      .msg_ack               (bd_llr_ack),
      .bd_mtx_slot_owed      (bd_mtx_slot_owed),
      .bd_cdc_local_fault    (bd_cdc_local_fault),
      .bd_cdc_remote_fault   (bd_cdc_remote_fault),
      .cfg_fault_en          (cfg_fault_en),
      .bd_pcs_req            (bd_pcs_req),
      .bd_pcs_slot_req       (bd_pcs_slot_req),
      .bd_pcs_slot_notice    (bd_pcs_slot_notice),
      .bd_pcs_msg_ready      (bd_pcs_msg_ready),
      .bd_pcs_msg_wait       (bd_pcs_msg_wait),
      .bd_pcs_tx_beat        (bd_pcs_tx_beat),
      .bd_pcs_tx_beat_mark   (bd_pcs_tx_beat_mark),
      .bd_pcs_ev_msg_sent    (bd_pcs_ev_msg_sent),
      .bd_pcs_ev_cut         (bd_pcs_ev_cut),
      .bd_fcor_beat          (bd_fcor_beat),
      .bd_fcor_beat_valid    (bd_fcor_beat_valid),
      .bd_fcor_beat_poison   (bd_fcor_beat_poison),
      .bd_fcor_beat_first    (bd_fcor_beat_first),
      .bd_fcor_beat_reseed   (bd_fcor_beat_reseed),
      .bd_fcor_beat_byp      (bd_fcor_beat_byp),
      .bd_fcor_beat_age      (bd_fcor_beat_age),
      .bd_fcor_byp_valid     (bd_fcor_byp_valid),
      .bd_fcor_byp_bad       (bd_fcor_byp_bad),
      .bd_fsyn_raw_sym       (bd_fsyn_raw_sym),
      .bd_fsyn_raw_valid     (bd_fsyn_raw_valid),
      .bd_fsyn_raw_cw_start  (bd_fsyn_raw_cw_start),
      .bd_fsyn_raw_cw_off    (bd_fsyn_raw_cw_off),
      .bd_lane_rx_cw_marker  (bd_fsyn_raw_cw_marker),
      .bd_lane_rx_align      (bd_lane_rx_align),
      .bd_lane_rx_stamp_shift(bd_lane_rx_stamp_shift),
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
      .bd_pcs_snoop_valid    (bd_pcs_snoop_valid),
      .bd_pcs_snoop_msg      (bd_pcs_snoop_msg),
      .bd_pcs_ev_bad_block   (bd_pcs_ev_bad_block),
      .bd_pcs_ev_msg_drop    (bd_pcs_ev_msg_drop)
  );

  // Lanes, both directions
  bd_lane u_lane (
      .clk_core              (clk_core),
      .rst_core_n            (rst_core_sync_n),
      .clk_rx                (clk_rx),
      .rst_rx_n              (rst_rx_sync_n),
      .bd_fenc_req           (bd_fenc_req),
      .bd_fenc_req_first     (bd_fenc_req_first),
      .bd_pcs_tx_beat        (bd_pcs_tx_beat),
      .bd_pcs_tx_beat_mark   (bd_pcs_tx_beat_mark),
      .bd_lane_req           (bd_lane_req),
      .bd_lane_req_reseed    (bd_lane_req_reseed),
      .bd_lane_mk_debt       (bd_lane_mk_debt),
      .bd_lane_tx_beat       (bd_lane_tx_beat),
      .bd_lane_tx_beat_valid (bd_lane_tx_beat_valid),
      .bd_lane_tx_beat_marker(bd_lane_tx_beat_marker),
      .bd_lane_tx_beat_mark  (bd_lane_tx_beat_mark),
      .bd_fenc_sym           (bd_fenc_sym),
      .bd_fenc_cw_start      (bd_fenc_cw_start),
      .bd_fenc_cw_off        (bd_fenc_cw_off),
      .bd_fenc_cw_marker     (bd_fenc_cw_marker),
      .lane_tx               (lane_tx),
      .bd_lane_ev_inj_sym    (bd_lane_ev_inj_sym),
      .cfg_mk_period_log2    (cfg_mk_period_log2),
      .cfg_prbs_tx_en        (cfg_prbs_tx_en),
      .cfg_inj_en            (cfg_inj_en),
      .cfg_inj_count         (cfg_inj_count),
      .cfg_inj_mode          (cfg_inj_mode),
      .cfg_inj_lane          (cfg_inj_lane),
      .cfg_inj_period        (cfg_inj_period),
      .cfg_inj_seed          (cfg_inj_seed),
      .lane_rx               (lane_rx),
      .bd_fcor_mk_valid      (bd_fcor_mk_valid),
      .bd_fcor_mk_good       (bd_fcor_mk_good),
      .bd_lane_rx_sym        (bd_lane_rx_sym),
      .bd_lane_rx_valid      (bd_lane_rx_valid),
      .bd_lane_rx_cw_start   (bd_lane_rx_cw_start),
      .bd_lane_rx_cw_off     (bd_lane_rx_cw_off),
      .bd_lane_rx_cw_marker  (bd_lane_rx_cw_marker),
      .bd_lane_rx_stamp_shift(bd_lane_rx_stamp_shift),
      .bd_lane_rx_lock       (bd_lane_rx_lock),
      .bd_lane_rx_align      (bd_lane_rx_align),
      .bd_lane_rx_map        (bd_lane_rx_map),
      .bd_lane_rx_skew       (bd_lane_rx_skew),
      .bd_lane_rx_skew_err   (bd_lane_rx_skew_err),
      .bd_lane_ev_bad_mk     (bd_lane_ev_bad_mk),
      .bd_lane_ev_bip_err    (bd_lane_ev_bip_err),
      .bd_lane_ev_prbs_err   (bd_lane_ev_prbs_err),
      .bd_lane_prbs_lock     (bd_lane_prbs_lock),
      .cfg_rx_mk_period_log2 (cfg_rx_mk_period_log2),
      .cfg_lock_good         (cfg_rx_lock_good),
      .cfg_lock_bad          (cfg_rx_lock_bad),
      .cfg_prbs_rx_en        (cfg_rx_prbs_rx_en)
  );

  // RS encoder
  bd_fenc #(
      .SYMS(BD_LINE_SYMS)
  ) u_fenc (
      .clk                   (clk_core),
      .rst_n                 (rst_core_sync_n),
      .bd_lane_tx_beat       (bd_lane_tx_beat),
      .bd_lane_tx_beat_valid (bd_lane_tx_beat_valid),
      .bd_lane_tx_beat_marker(bd_lane_tx_beat_marker),
      .bd_lane_tx_beat_mark  (bd_lane_tx_beat_mark),
      .bd_fenc_req           (bd_fenc_req),
      .bd_fenc_req_first     (bd_fenc_req_first),
      .bd_fenc_sym           (bd_fenc_sym),
      .bd_fenc_cw_start      (bd_fenc_cw_start),
      .bd_fenc_cw_off        (bd_fenc_cw_off),
      .bd_fenc_cw_marker     (bd_fenc_cw_marker),
      .bd_fenc_ts_fire       (bd_fenc_ts_fire)
  );

  // Syndromes and codeword buffer
  bd_fsyn #(
      .SYMS(BD_LINE_SYMS)
  ) u_fsyn (
      .clk                  (clk_rx),
      .rst_n                (rst_rx_sync_n),
      .bd_lane_rx_sym       (bd_lane_rx_sym),
      .bd_lane_rx_valid     (bd_lane_rx_valid),
      .bd_lane_rx_cw_start  (bd_lane_rx_cw_start),
      .bd_lane_rx_cw_off    (bd_lane_rx_cw_off),
      .bd_lane_rx_cw_marker (bd_lane_rx_cw_marker),
      .bd_fsyn_syn_valid    (bd_fsyn_syn_valid),
      .bd_fsyn_syn          (bd_fsyn_syn),
      .bd_fsyn_syn_nz       (bd_fsyn_syn_nz),
      .bd_fsyn_syn_marker   (bd_fsyn_syn_marker),
      .bd_fsyn_raw_sym      (bd_fsyn_raw_sym),
      .bd_fsyn_raw_valid    (bd_fsyn_raw_valid),
      .bd_fsyn_raw_cw_start (bd_fsyn_raw_cw_start),
      .bd_fsyn_raw_cw_off   (bd_fsyn_raw_cw_off),
      .bd_fsyn_raw_cw_marker(bd_fsyn_raw_cw_marker),
      .bd_fsyn_dly_sym      (bd_fsyn_dly_sym),
      .bd_fsyn_dly_valid    (bd_fsyn_dly_valid),
      .bd_fsyn_dly_cw_start (bd_fsyn_dly_cw_start),
      .bd_fsyn_dly_cw_off   (bd_fsyn_dly_cw_off),
      .bd_fsyn_dly_cw_marker(bd_fsyn_dly_cw_marker)
  );

  // Key-equation solver
  bd_fkes #(
      .SYMS(BD_LINE_SYMS)
  ) u_fkes (
      .clk              (clk_rx),
      .rst_n            (rst_rx_sync_n),
      .bd_fsyn_syn_valid(bd_fsyn_syn_valid),
      .bd_fsyn_syn      (bd_fsyn_syn),
      .bd_fkes_valid    (bd_fkes_valid),
      .bd_fkes_lambda   (bd_fkes_lambda),
      .bd_fkes_omega    (bd_fkes_omega),
      .bd_fkes_deg      (bd_fkes_deg),
      .bd_fkes_fail     (bd_fkes_fail)
  );

  // Chien search, correction and poison
  bd_fcor #(
      .SYMS(BD_LINE_SYMS)
  ) u_fcor (
      .clk                   (clk_rx),
      .rst_n                 (rst_rx_sync_n),
      .bd_fkes_valid         (bd_fkes_valid),
      .bd_fkes_lambda        (bd_fkes_lambda),
      .bd_fkes_omega         (bd_fkes_omega),
      .bd_fkes_deg           (bd_fkes_deg),
      .bd_fkes_fail          (bd_fkes_fail),
      .bd_fsyn_syn_valid     (bd_fsyn_syn_valid),
      .bd_fsyn_syn_nz        (bd_fsyn_syn_nz),
      .bd_fsyn_dly_sym       (bd_fsyn_dly_sym),
      .bd_fsyn_dly_valid     (bd_fsyn_dly_valid),
      .bd_fsyn_dly_cw_start  (bd_fsyn_dly_cw_start),
      .bd_fsyn_dly_cw_off    (bd_fsyn_dly_cw_off),
      .bd_fsyn_dly_cw_marker (bd_fsyn_dly_cw_marker),
      .bd_fsyn_raw_sym       (bd_fsyn_raw_sym),
      .bd_fsyn_raw_valid     (bd_fsyn_raw_valid),
      .bd_fsyn_raw_cw_start  (bd_fsyn_raw_cw_start),
      .bd_fsyn_raw_cw_off    (bd_fsyn_raw_cw_off),
      .bd_fsyn_raw_cw_marker (bd_fsyn_raw_cw_marker),
      .bd_lane_rx_stamp_shift(bd_lane_rx_stamp_shift),
      .cfg_bypass            (cfg_rx_bypass),
      .cfg_deg_window        (cfg_rx_deg_window),
      .cfg_deg_set           (cfg_rx_deg_set),
      .cfg_deg_clr           (cfg_rx_deg_clr),
      .bd_fcor_beat          (bd_fcor_beat),
      .bd_fcor_beat_valid    (bd_fcor_beat_valid),
      .bd_fcor_beat_poison   (bd_fcor_beat_poison),
      .bd_fcor_beat_first    (bd_fcor_beat_first),
      .bd_fcor_beat_reseed   (bd_fcor_beat_reseed),
      .bd_fcor_beat_byp      (bd_fcor_beat_byp),
      .bd_fcor_beat_age      (bd_fcor_beat_age),
      .bd_fcor_mk_valid      (bd_fcor_mk_valid),
      .bd_fcor_mk_good       (bd_fcor_mk_good),
      .bd_fcor_uncorr        (bd_fcor_uncorr),
      .bd_fcor_byp_valid     (bd_fcor_byp_valid),
      .bd_fcor_byp_bad       (bd_fcor_byp_bad),
      .bd_fcor_ev_corr_cw    (bd_fcor_ev_corr_cw),
      .bd_fcor_ev_uncorr_cw  (bd_fcor_ev_uncorr_cw),
      .bd_fcor_ev_corr_sym   (bd_fcor_ev_corr_sym),
      .bd_fcor_ev_lane_sym   (bd_fcor_ev_lane_sym),
      .bd_fcor_deg_alarm     (bd_fcor_deg_alarm)
  );

  // Clock crossing
  bd_cdc #(
      .STAT_W   (RX_STAT_W),
      .CNT_N    (BD_RXCNT_NUM),
      .CNT_EV_W (RX_EV_W),
      .CFG_W    (RX_CFG_W),
      .CFG_RESET(RX_CFG_RESET)
  ) u_cdc (
      .clk_rx                (clk_rx),
      .rst_rx_n              (rst_rx_sync_n),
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
      .bd_pcs_snoop_valid    (bd_pcs_snoop_valid),
      .bd_pcs_snoop_msg      (bd_pcs_snoop_msg),
      .bd_fcor_uncorr        (bd_fcor_uncorr),
      .bd_fcor_byp_valid     (bd_fcor_byp_valid),
      .bd_fcor_byp_bad       (bd_fcor_byp_bad),
      .rx_status             (rx_status_rx),
      .rx_events             (rx_events),
      .bd_cdc_cfg_rx         (bd_cdc_cfg_rx),
      .clk_core              (clk_core),
      .rst_core_n            (rst_core_sync_n),
      .cfg_rx_core           (cfg_rx_core),
      .bd_cdc_words          (bd_cdc_words),
      .bd_cdc_ctrl           (bd_cdc_ctrl),
      .bd_cdc_poison         (bd_cdc_poison),
      .bd_cdc_valid          (bd_cdc_valid),
      .bd_cdc_first          (bd_cdc_first),
      .bd_cdc_byp            (bd_cdc_byp),
      .bd_cdc_age            (bd_cdc_age),
      .bd_cdc_verdict_valid  (bd_cdc_verdict_valid),
      .bd_cdc_verdict_bad    (bd_cdc_verdict_bad),
      .bd_cdc_nack_valid     (bd_cdc_nack_valid),
      .bd_cdc_nack_msg       (bd_cdc_nack_msg),
      .bd_cdc_uncorr         (bd_cdc_uncorr),
      .bd_cdc_status         (bd_cdc_status),
      .bd_cdc_local_fault    (bd_cdc_local_fault),
      .bd_cdc_remote_fault   (bd_cdc_remote_fault),
      .bd_cdc_link_up        (bd_cdc_link_up),
      .bd_cdc_rxcnt          (bd_cdc_rxcnt),
      .bd_cdc_rxcnt_fresh    (bd_cdc_rxcnt_fresh),
      .bd_cdc_ovf            (bd_cdc_ovf),
      .bd_cdc_unf            (bd_cdc_unf),
      .bd_cdc_msg_ovf        (bd_cdc_msg_ovf),
      .bd_cdc_ev_delete      (bd_cdc_ev_delete),
      .bd_cdc_ev_insert      (bd_cdc_ev_insert)
  );

  // MAC receive
  bd_mrx u_mrx (
      .clk                  (clk_core),
      .rst_n                (rst_core_sync_n),
      .bd_cdc_valid         (bd_cdc_valid),
      .bd_cdc_words         (bd_cdc_words),
      .bd_cdc_ctrl          (bd_cdc_ctrl),
      .bd_cdc_poison        (bd_cdc_poison),
      .bd_cdc_first         (bd_cdc_first),
      .bd_cdc_byp           (bd_cdc_byp),
      .bd_cdc_age           (bd_cdc_age),
      .bd_cdc_verdict_valid (bd_cdc_verdict_valid),
      .bd_cdc_verdict_bad   (bd_cdc_verdict_bad),
      .time_now             (time_now),
      .time_incr            (time_incr),
      .rx_valid             (bd_mrx_rx_valid),
      .rx_data              (bd_mrx_rx_data),
      .rx_sop               (bd_mrx_rx_sop),
      .rx_eop               (bd_mrx_rx_eop),
      .rx_empty             (bd_mrx_rx_empty),
      .rx_class             (bd_mrx_rx_class),
      .rx_status            (bd_mrx_rx_status),
      .bd_mrx_rx_seq        (bd_mrx_rx_seq),
      .bd_mrx_rx_replay     (bd_mrx_rx_replay),
      .rx_ts_valid          (bd_mrx_ts_valid),
      .rx_ts_seg            (bd_mrx_ts_seg),
      .rx_ts_time           (bd_mrx_ts_time),
      .bd_mrx_msg_valid     (bd_mrx_msg_valid),
      .bd_mrx_msg           (bd_mrx_msg),
      .bd_mrx_ack_valid     (bd_mrx_ack_valid),
      .bd_mrx_ack           (bd_mrx_ack),
      .bd_mrx_held_starts   (bd_mrx_held_starts),
      .bd_mrx_ev_frames     (bd_mrx_ev_frames),
      .bd_mrx_ev_bytes      (bd_mrx_ev_bytes),
      .bd_mrx_ev_bins       (bd_mrx_ev_bins),
      .bd_mrx_ev_fcs        (bd_mrx_ev_fcs),
      .bd_mrx_ev_length     (bd_mrx_ev_length),
      .bd_mrx_ev_poison     (bd_mrx_ev_poison),
      .bd_mrx_ev_retry      (bd_mrx_ev_retry),
      .bd_mrx_ev_error      (bd_mrx_ev_error),
      .bd_mrx_ev_msg_drop   (bd_mrx_ev_msg_drop),
      .bd_mrx_ev_empty_frame(bd_mrx_ev_empty_frame),
      .bd_mrx_ev_verdict_bad(bd_mrx_ev_verdict_bad),
      .bd_mrx_ev_overflow   (bd_mrx_ev_overflow),
      .bd_mrx_ev_undersize  (bd_mrx_ev_undersize),
      .bd_mrx_ev_oversize   (bd_mrx_ev_oversize)
  );


  // Credit flow control between the client TX bus and retry
  bd_cbf u_cbf (
      .clk                  (clk_core),
      .rst_n                (rst_core_sync_n),
      .cfg_credit_en        (cfg_credit_en),
      .cfg_retry_en         (cfg_retry_en),
      .cfg_cbf_tx_buf       (cfg_cbf_tx_buf),
      .cfg_cbf_rx_buf       (cfg_cbf_rx_buf),
      .cfg_cbf_deadline     (cfg_cbf_deadline),
      .cfg_llr_refresh      (cfg_llr_refresh),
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
      .tx_credit_ok         (tx_credit_ok),
      .bd_cbf_tx_valid      (bd_cbf_tx_valid),
      .bd_llr_tx_ready      (bd_llr_tx_ready),
      .bd_cbf_tx_data       (bd_cbf_tx_data),
      .bd_cbf_tx_sop        (bd_cbf_tx_sop),
      .bd_cbf_tx_eop        (bd_cbf_tx_eop),
      .bd_cbf_tx_err        (bd_cbf_tx_err),
      .bd_cbf_tx_empty      (bd_cbf_tx_empty),
      .bd_cbf_tx_class      (bd_cbf_tx_class),
      .bd_cbf_tx_ts_req     (bd_cbf_tx_ts_req),
      .bd_cbf_tx_ts_tag     (bd_cbf_tx_ts_tag),
      .rx_valid             (rx_valid),
      .rx_sop               (rx_sop),
      .rx_eop               (rx_eop),
      .rx_empty             (rx_empty),
      .rx_class             (rx_class),
      .rx_status            (rx_status),
      .cr_release_valid     (cr_release_valid),
      .cr_release_class     (cr_release_class),
      .cr_release_units     (cr_release_units),
      .cr_drained           (cr_drained),
      .bd_mrx_msg_valid     (bd_mrx_msg_valid),
      .bd_mrx_msg           (bd_mrx_msg),
      .bd_llr_cr_sent       (bd_llr_cr_sent),
      .bd_llr_cr_sent_class (bd_llr_cr_sent_class),
      .bd_llr_cr_sent_count (bd_llr_cr_sent_count),
      .bd_llr_cr_sent_ahead (bd_llr_cr_sent_ahead),
      .bd_llr_refresh       (bd_llr_refresh),
      .bd_llr_tx_session_up (bd_llr_tx_session_up),
      .bd_llr_tx_init_done  (bd_llr_tx_init_done),
      .bd_llr_rx_init       (bd_llr_rx_init),
      .bd_llr_rx_reset_mark (bd_llr_rx_reset_mark),
      .bd_llr_link_drop     (bd_llr_link_drop),
      .bd_cbf_cr_due        (bd_cbf_cr_due),
      .bd_cbf_cr_urgent     (bd_cbf_cr_urgent),
      .bd_cbf_cr_class      (bd_cbf_cr_class),
      .bd_cbf_cr_count      (bd_cbf_cr_count),
      .bd_cbf_cr_ahead      (bd_cbf_cr_ahead),
      .bd_cbf_hold_init_ack (bd_cbf_hold_init_ack),
      .bd_cbf_ev_drop       (bd_cbf_ev_drop),
      .bd_cbf_ev_overflow   (bd_cbf_ev_overflow),
      .bd_cbf_alarm_overflow(bd_cbf_alarm_overflow)
  );

  // Link-level retry
  bd_llr u_llr (
      .clk                   (clk_core),
      .rst_n                 (rst_core_sync_n),
      .rst_first             (rst_core_first),
      .cfg_retry_en          (cfg_retry_en),
      .cfg_llr_ack_frames    (cfg_llr_ack_frames),
      .cfg_llr_ack_time      (cfg_llr_ack_time),
      .cfg_llr_replay_timeout(cfg_llr_replay_timeout),
      .cfg_llr_nack_resend   (cfg_llr_nack_resend),
      .cfg_llr_refresh       (cfg_llr_refresh),
      .link_up               (bd_cdc_link_up),
      .bd_cdc_remote_fault   (bd_cdc_remote_fault),
      .tx_valid              (tx_valid),
      .tx_ready              (tx_ready),
      .tx_sop                (tx_sop),
      .tx_eop                (tx_eop),
      .bd_cbf_tx_valid       (bd_cbf_tx_valid),
      .bd_cbf_tx_data        (bd_cbf_tx_data),
      .bd_cbf_tx_sop         (bd_cbf_tx_sop),
      .bd_cbf_tx_eop         (bd_cbf_tx_eop),
      .bd_cbf_tx_err         (bd_cbf_tx_err),
      .bd_cbf_tx_empty       (bd_cbf_tx_empty),
      .bd_cbf_tx_class       (bd_cbf_tx_class),
      .bd_cbf_tx_ts_req      (bd_cbf_tx_ts_req),
      .bd_cbf_tx_ts_tag      (bd_cbf_tx_ts_tag),
      .bd_llr_tx_ready       (bd_llr_tx_ready),
      .bd_llr_tx_valid       (bd_llr_tx_valid),
      .bd_llr_tx_data        (bd_llr_tx_data),
      .bd_llr_tx_sop         (bd_llr_tx_sop),
      .bd_llr_tx_eop         (bd_llr_tx_eop),
      .bd_llr_tx_err         (bd_llr_tx_err),
      .bd_llr_tx_empty       (bd_llr_tx_empty),
      .bd_llr_tx_class       (bd_llr_tx_class),
      .bd_llr_tx_ts_req      (bd_llr_tx_ts_req),
      .bd_llr_tx_ts_tag      (bd_llr_tx_ts_tag),
      .bd_llr_tx_link        (bd_llr_tx_link),
      .bd_llr_seq            (bd_llr_seq),
      .bd_llr_replay         (bd_llr_replay),
      .bd_llr_abort          (bd_llr_abort),
      .bd_llr_purge          (bd_llr_purge),
      .bd_mtx_tx_ready       (bd_mtx_tx_ready),
      .bd_mtx_tx_empty       (bd_mtx_tx_empty),
      .bd_mrx_rx_valid       (bd_mrx_rx_valid),
      .bd_mrx_rx_data        (bd_mrx_rx_data),
      .bd_mrx_rx_sop         (bd_mrx_rx_sop),
      .bd_mrx_rx_eop         (bd_mrx_rx_eop),
      .bd_mrx_rx_empty       (bd_mrx_rx_empty),
      .bd_mrx_rx_class       (bd_mrx_rx_class),
      .bd_mrx_rx_status      (bd_mrx_rx_status),
      .bd_mrx_rx_seq         (bd_mrx_rx_seq),
      .bd_mrx_rx_replay      (bd_mrx_rx_replay),
      .bd_mrx_ts_valid       (bd_mrx_ts_valid),
      .bd_mrx_ts_seg         (bd_mrx_ts_seg),
      .bd_mrx_ts_time        (bd_mrx_ts_time),
      .rx_valid              (rx_valid),
      .rx_data               (rx_data),
      .rx_sop                (rx_sop),
      .rx_eop                (rx_eop),
      .rx_empty              (rx_empty),
      .rx_class              (rx_class),
      .rx_status             (rx_status),
      .rx_ts_valid           (rx_ts_valid),
      .rx_ts_seg             (rx_ts_seg),
      .rx_ts_time            (rx_ts_time),
      .rx_ts_replay          (rx_ts_replay),
      .bd_mrx_msg_valid      (bd_mrx_msg_valid),
      .bd_mrx_msg            (bd_mrx_msg),
      .bd_mrx_ack_valid      (bd_mrx_ack_valid),
      .bd_mrx_ack            (bd_mrx_ack),
      .bd_mrx_held_starts    (bd_mrx_held_starts),
      .bd_cdc_nack_valid     (bd_cdc_nack_valid),
      .bd_cdc_nack_msg       (bd_cdc_nack_msg),
      .bd_cdc_uncorr         (bd_cdc_uncorr),
      .bd_llr_msg_valid      (bd_llr_msg_valid),
      .bd_llr_msg_data       (bd_llr_msg_data),
      .bd_llr_msg_urgent     (bd_llr_msg_urgent),
      .bd_llr_msg_nack       (bd_llr_msg_nack),
      .bd_llr_ack            (bd_llr_ack),
      .bd_llr_ack_valid      (bd_llr_ack_valid),
      .bd_pcs_msg_ready      (bd_pcs_msg_ready),
      .bd_cbf_cr_due         (bd_cbf_cr_due),
      .bd_cbf_cr_urgent      (bd_cbf_cr_urgent),
      .bd_cbf_cr_class       (bd_cbf_cr_class),
      .bd_cbf_cr_count       (bd_cbf_cr_count),
      .bd_cbf_cr_ahead       (bd_cbf_cr_ahead),
      .bd_llr_cr_sent        (bd_llr_cr_sent),
      .bd_llr_cr_sent_class  (bd_llr_cr_sent_class),
      .bd_llr_cr_sent_count  (bd_llr_cr_sent_count),
      .bd_llr_cr_sent_ahead  (bd_llr_cr_sent_ahead),
      .bd_llr_refresh        (bd_llr_refresh),
      .bd_cbf_hold_init_ack  (bd_cbf_hold_init_ack),
      .bd_llr_tx_session_up  (bd_llr_tx_session_up),
      .bd_llr_tx_init_done   (bd_llr_tx_init_done),
      .bd_llr_rx_init        (bd_llr_rx_init),
      .bd_llr_rx_reset_mark  (bd_llr_rx_reset_mark),
      .bd_llr_link_drop      (bd_llr_link_drop),
      .bd_llr_ev_nack_sent   (bd_llr_ev_nack_sent),
      .bd_llr_ev_nack_taken  (bd_llr_ev_nack_taken),
      .bd_llr_ev_replay      (bd_llr_ev_replay),
      .bd_llr_ev_timeout     (bd_llr_ev_timeout),
      .bd_llr_ev_dup         (bd_llr_ev_dup),
      .bd_llr_ev_future      (bd_llr_ev_future),
      .bd_llr_ev_init        (bd_llr_ev_init),
      .bd_llr_ev_link_drop   (bd_llr_ev_link_drop),
      .bd_llr_alarm_timeout  (bd_llr_alarm_timeout)
  );

endmodule
