// Lane unit

module bd_lane (
    clk_core,
    rst_core_n,
    clk_rx,
    rst_rx_n,
    bd_fenc_req,
    bd_fenc_req_first,
    bd_pcs_tx_beat,
    bd_pcs_tx_beat_mark,
    bd_lane_req,
    bd_lane_req_reseed,
    bd_lane_mk_debt,
    bd_lane_tx_beat,
    bd_lane_tx_beat_valid,
    bd_lane_tx_beat_marker,
    bd_lane_tx_beat_mark,
    bd_fenc_sym,
    bd_fenc_cw_start,
    bd_fenc_cw_off,
    bd_fenc_cw_marker,
    lane_tx,
    bd_lane_ev_inj_sym,
    cfg_mk_period_log2,
    cfg_prbs_tx_en,
    cfg_inj_en,
    cfg_inj_count,
    cfg_inj_mode,
    cfg_inj_lane,
    cfg_inj_period,
    cfg_inj_seed,
    lane_rx,
    bd_fcor_mk_valid,
    bd_fcor_mk_good,
    bd_lane_rx_sym,
    bd_lane_rx_valid,
    bd_lane_rx_cw_start,
    bd_lane_rx_cw_off,
    bd_lane_rx_cw_marker,
    bd_lane_rx_stamp_shift,
    bd_lane_rx_lock,
    bd_lane_rx_align,
    bd_lane_rx_map,
    bd_lane_rx_skew,
    bd_lane_rx_skew_err,
    bd_lane_ev_bad_mk,
    bd_lane_ev_bip_err,
    bd_lane_ev_prbs_err,
    bd_lane_prbs_lock,
    cfg_rx_mk_period_log2,
    cfg_lock_good,
    cfg_lock_bad,
    cfg_prbs_rx_en
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Repeated structures, narrowed only for a reduced layout
  parameter integer TRACKS = BD_LANE_TRACKS;
  parameter integer FIFO_DEPTH = BD_LANE_FIFO_DEPTH;

  input wire clk_core;
  input wire rst_core_n;
  input wire clk_rx;
  input wire rst_rx_n;

  // TX schedule
  input wire bd_fenc_req;
  input wire bd_fenc_req_first;
  input wire [BD_BEAT_W-1:0] bd_pcs_tx_beat;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_pcs_tx_beat_mark;
  output wire bd_lane_req;
  output wire bd_lane_req_reseed;
  output wire bd_lane_mk_debt;
  output wire [BD_BEAT_W-1:0] bd_lane_tx_beat;
  output wire bd_lane_tx_beat_valid;
  output wire bd_lane_tx_beat_marker;
  output wire [BD_BLOCKS_PER_BEAT-1:0] bd_lane_tx_beat_mark;

  // TX line
  input wire [BD_LINE_W-1:0] bd_fenc_sym;
  input wire bd_fenc_cw_start;
  input wire [BD_LANE_CW_OFF_W-1:0] bd_fenc_cw_off;
  input wire bd_fenc_cw_marker;
  output wire [BD_LINE_W-1:0] lane_tx;
  output wire [BD_LANE_INJ_EV_W-1:0] bd_lane_ev_inj_sym;

  // TX configuration
  input wire [BD_LANE_PERIOD_LOG2_W-1:0] cfg_mk_period_log2;
  input wire cfg_prbs_tx_en;
  input wire cfg_inj_en;
  input wire [BD_LANE_INJ_COUNT_W-1:0] cfg_inj_count;
  input wire [BD_LANE_INJ_MODE_W-1:0] cfg_inj_mode;
  input wire [BD_LANE_ID_W-1:0] cfg_inj_lane;
  input wire [BD_LANE_INJ_PERIOD_W-1:0] cfg_inj_period;
  input wire [BD_LANE_INJ_SEED_W-1:0] cfg_inj_seed;

  // RX line
  input wire [BD_LINE_W-1:0] lane_rx;
  input wire bd_fcor_mk_valid;
  input wire [BD_LANES-1:0] bd_fcor_mk_good;
  output wire [BD_LINE_W-1:0] bd_lane_rx_sym;
  output wire bd_lane_rx_valid;
  output wire bd_lane_rx_cw_start;
  output wire [BD_LANE_CW_OFF_W-1:0] bd_lane_rx_cw_off;
  output wire bd_lane_rx_cw_marker;
  output wire [BD_LANES * BD_LANE_STAMP_W-1:0] bd_lane_rx_stamp_shift;

  // RX status and events
  output wire [BD_LANES-1:0] bd_lane_rx_lock;
  output wire bd_lane_rx_align;
  output wire [BD_LANES * BD_LANE_ID_W-1:0] bd_lane_rx_map;
  output wire [BD_LANE_SKEW_W-1:0] bd_lane_rx_skew;
  output wire bd_lane_rx_skew_err;
  output reg [BD_LANES-1:0] bd_lane_ev_bad_mk;
  output reg [BD_LANES-1:0] bd_lane_ev_bip_err;
  output wire [BD_LANES * BD_LANE_PRBS_EV_W-1:0] bd_lane_ev_prbs_err;
  output wire [BD_LANES-1:0] bd_lane_prbs_lock;

  // RX configuration
  input wire [BD_LANE_PERIOD_LOG2_W-1:0] cfg_rx_mk_period_log2;
  input wire [BD_LANE_LOCK_CNT_W-1:0] cfg_lock_good;
  input wire [BD_LANE_LOCK_CNT_W-1:0] cfg_lock_bad;
  input wire cfg_prbs_rx_en;

  // TX schedule and marker beats
  wire [BD_LANES*BD_LANE_BIP_W-1:0] tx_bip;
  bd_lane_tx_sched u_tx_sched (
      .clk                   (clk_core),
      .rst_n                 (rst_core_n),
      .bd_fenc_req           (bd_fenc_req),
      .bd_fenc_req_first     (bd_fenc_req_first),
      .bd_pcs_tx_beat        (bd_pcs_tx_beat),
      .bd_pcs_tx_beat_mark   (bd_pcs_tx_beat_mark),
      .cfg_mk_period_log2    (cfg_mk_period_log2),
      .bip                   (tx_bip),
      .bd_lane_req           (bd_lane_req),
      .bd_lane_req_reseed    (bd_lane_req_reseed),
      .bd_lane_mk_debt       (bd_lane_mk_debt),
      .bd_lane_tx_beat       (bd_lane_tx_beat),
      .bd_lane_tx_beat_valid (bd_lane_tx_beat_valid),
      .bd_lane_tx_beat_marker(bd_lane_tx_beat_marker),
      .bd_lane_tx_beat_mark  (bd_lane_tx_beat_mark)
  );

  // TX error pattern
  wire [BD_LINE_W-1:0] inj_s2;
  bd_lane_inject u_inject (
      .clk               (clk_core),
      .rst_n             (rst_core_n),
      .bd_fenc_cw_start  (bd_fenc_cw_start),
      .bd_fenc_cw_off    (bd_fenc_cw_off),
      .cfg_inj_en        (cfg_inj_en),
      .cfg_inj_count     (cfg_inj_count),
      .cfg_inj_mode      (cfg_inj_mode),
      .cfg_inj_lane      (cfg_inj_lane),
      .cfg_inj_seed      (cfg_inj_seed),
      .cfg_inj_period    (cfg_inj_period),
      .inj_s2            (inj_s2),
      .bd_lane_ev_inj_sym(bd_lane_ev_inj_sym)
  );

  // TX striping
  bd_lane_tx_stripe u_tx_stripe (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .bd_fenc_sym      (bd_fenc_sym),
      .bd_fenc_cw_start (bd_fenc_cw_start),
      .bd_fenc_cw_off   (bd_fenc_cw_off),
      .bd_fenc_cw_marker(bd_fenc_cw_marker),
      .inj_s2           (inj_s2),
      .cfg_prbs_tx_en   (cfg_prbs_tx_en),
      .bip              (tx_bip),
      .lane_tx          (lane_tx)
  );

  // Register the RX marker period
  // The setting comes from a register in cdc and fans out to the candidate compare of
  // every lane, so it is registered here and acts one cycle later.
  reg [BD_LANE_PERIOD_LOG2_W-1:0] rx_period_log2;
  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) rx_period_log2 <= BD_MK_PERIOD_LOG2_RESET;
    else rx_period_log2 <= cfg_rx_mk_period_log2;
  end

  // RX per lane search, lock, delay and PRBS check
  wire [               BD_LANES-1:0] mk_evt;
  wire [               BD_LANES-1:0] bad_mk;
  wire [               BD_LANES-1:0] bip_err;
  wire [ BD_LANES*BD_LANE_OFF_W-1:0] mk_off;
  wire [BD_LANES*BD_LANE_SKEW_W-1:0] delay;
  wire [ BD_LANES*BD_LANE_OFF_W-1:0] shift;
  wire [              BD_LINE_W-1:0] aligned_s2;
  wire                               force_relock;
  wire [  BD_LANES*BD_LANE_ID_W-1:0] inverse_map;
  wire                               frame_init;
  wire                               frame_age;

  genvar lane;
  generate
    for (lane = 0; lane < BD_LANES; lane = lane + 1) begin : g_rx
      wire [    BD_LANE_W-1:0] word_s1;
      wire [  2*BD_LANE_W-1:0] window_s4;
      wire [    BD_LANE_W-1:0] hit_s4;
      wire                     first_hit_s4;
      wire [BD_LANE_OFF_W-1:0] first_off_s4;
      wire                     second_hit_s4;
      wire [BD_LANE_OFF_W-1:0] second_off_s4;
      wire [BD_LANE_OFF_W-1:0] watch_off;

      bd_lane_rx_align u_align (
          .clk          (clk_rx),
          .rst_n        (rst_rx_n),
          .lane_word    (lane_rx[BD_LANE_W*lane+:BD_LANE_W]),
          .watch_off    (watch_off),
          .word_s1      (word_s1),
          .window_s4    (window_s4),
          .hit_s4       (hit_s4),
          .first_hit_s4 (first_hit_s4),
          .first_off_s4 (first_off_s4),
          .second_hit_s4(second_hit_s4),
          .second_off_s4(second_off_s4)
      );

      bd_lane_rx_lock #(
          .TRACKS(TRACKS)
      ) u_lock (
          .clk                  (clk_rx),
          .rst_n                (rst_rx_n),
          .window_s4            (window_s4),
          .hit_s4               (hit_s4),
          .first_hit_s4         (first_hit_s4),
          .first_off_s4         (first_off_s4),
          .second_hit_s4        (second_hit_s4),
          .second_off_s4        (second_off_s4),
          .cfg_rx_mk_period_log2(rx_period_log2),
          .cfg_lock_good        (cfg_lock_good),
          .cfg_lock_bad         (cfg_lock_bad),
          .group_aligned        (bd_lane_rx_align),
          .verdict_valid        (bd_fcor_mk_valid),
          .verdict_good         (bd_fcor_mk_good[bd_lane_rx_map[BD_LANE_ID_W*lane+:BD_LANE_ID_W]]),
          .force_relock         (force_relock),
          .watch_off            (watch_off),
          .lock                 (bd_lane_rx_lock[lane]),
          .lane_id              (bd_lane_rx_map[BD_LANE_ID_W*lane+:BD_LANE_ID_W]),
          .mk_evt               (mk_evt[lane]),
          .mk_off               (mk_off[BD_LANE_OFF_W*lane+:BD_LANE_OFF_W]),
          .ev_bad_mk            (bad_mk[lane]),
          .ev_bip_err           (bip_err[lane])
      );

      bd_lane_rx_fifo #(
          .FIFO_DEPTH(FIFO_DEPTH)
      ) u_fifo (
          .clk       (clk_rx),
          .rst_n     (rst_rx_n),
          .word_s1   (word_s1),
          .delay     (delay[BD_LANE_SKEW_W*lane+:BD_LANE_SKEW_W]),
          .shift     (shift[BD_LANE_OFF_W*lane+:BD_LANE_OFF_W]),
          .aligned_s2(aligned_s2[BD_LANE_W*lane+:BD_LANE_W])
      );

      bd_lane_prbs_check u_prbs_check (
          .clk        (clk_rx),
          .rst_n      (rst_rx_n),
          .enable     (cfg_prbs_rx_en),
          .word_s1    (word_s1),
          .error_count(bd_lane_ev_prbs_err[BD_LANE_PRBS_EV_W*lane+:BD_LANE_PRBS_EV_W]),
          .prbs_lock  (bd_lane_prbs_lock[lane])
      );
    end
  endgenerate

  // Register the marker events
  // A bad marker follows the fcor verdict through gates, and a BIP error compares the
  // marker field picked from the whole word, so both are registered here and reach
  // the statistics one cycle later.
  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      bd_lane_ev_bad_mk  <= {BD_LANES{1'b0}};
      bd_lane_ev_bip_err <= {BD_LANES{1'b0}};
    end else begin
      bd_lane_ev_bad_mk  <= bad_mk;
      bd_lane_ev_bip_err <= bip_err;
    end
  end

  // RX deskew control
  bd_lane_rx_deskew #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_deskew (
      .clk                  (clk_rx),
      .rst_n                (rst_rx_n),
      .lock                 (bd_lane_rx_lock),
      .lane_id              (bd_lane_rx_map),
      .mk_evt               (mk_evt),
      .mk_off               (mk_off),
      .cfg_rx_mk_period_log2(rx_period_log2),
      .aligned              (bd_lane_rx_align),
      .delay                (delay),
      .shift                (shift),
      .stamp_shift          (bd_lane_rx_stamp_shift),
      .inverse_map          (inverse_map),
      .skew                 (bd_lane_rx_skew),
      .skew_err             (bd_lane_rx_skew_err),
      .force_relock         (force_relock),
      .frame_init           (frame_init),
      .frame_age            (frame_age)
  );

  // RX destripe
  bd_lane_rx_destripe u_destripe (
      .clk                  (clk_rx),
      .rst_n                (rst_rx_n),
      .aligned_s2           (aligned_s2),
      .inverse_map          (inverse_map),
      .aligned              (bd_lane_rx_align),
      .frame_init           (frame_init),
      .frame_age            (frame_age),
      .cfg_rx_mk_period_log2(rx_period_log2),
      .bd_lane_rx_sym       (bd_lane_rx_sym),
      .bd_lane_rx_valid     (bd_lane_rx_valid),
      .bd_lane_rx_cw_start  (bd_lane_rx_cw_start),
      .bd_lane_rx_cw_off    (bd_lane_rx_cw_off),
      .bd_lane_rx_cw_marker (bd_lane_rx_cw_marker)
  );

endmodule
