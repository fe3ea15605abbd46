// FEC correction unit

module bd_fcor #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fkes_valid,
    bd_fkes_lambda,
    bd_fkes_omega,
    bd_fkes_deg,
    bd_fkes_fail,
    bd_fsyn_syn_valid,
    bd_fsyn_syn_nz,
    bd_fsyn_dly_sym,
    bd_fsyn_dly_valid,
    bd_fsyn_dly_cw_start,
    bd_fsyn_dly_cw_off,
    bd_fsyn_dly_cw_marker,
    bd_fsyn_raw_sym,
    bd_fsyn_raw_valid,
    bd_fsyn_raw_cw_start,
    bd_fsyn_raw_cw_off,
    bd_fsyn_raw_cw_marker,
    bd_lane_rx_stamp_shift,
    cfg_bypass,
    cfg_deg_window,
    cfg_deg_set,
    cfg_deg_clr,
    bd_fcor_beat,
    bd_fcor_beat_valid,
    bd_fcor_beat_poison,
    bd_fcor_beat_first,
    bd_fcor_beat_reseed,
    bd_fcor_beat_byp,
    bd_fcor_beat_age,
    bd_fcor_mk_valid,
    bd_fcor_mk_good,
    bd_fcor_uncorr,
    bd_fcor_byp_valid,
    bd_fcor_byp_bad,
    bd_fcor_ev_corr_cw,
    bd_fcor_ev_uncorr_cw,
    bd_fcor_ev_corr_sym,
    bd_fcor_ev_lane_sym,
    bd_fcor_deg_alarm
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS = bd_fcor_positions(SYMS);
  localparam integer CHUNKS = BD_CW_SYMS / POS;
  localparam integer CHUNK_IDX_W = $clog2(CHUNKS);
  localparam integer CHUNK_W = POS * BD_SYM_W;
  localparam integer LINE_W = SYMS * BD_SYM_W;

  input wire clk;
  input wire rst_n;
  input wire bd_fkes_valid;
  input wire [BD_FCOR_LAMBDA_W-1:0] bd_fkes_lambda;
  input wire [BD_FCOR_OMEGA_W-1:0] bd_fkes_omega;
  input wire [BD_FCOR_DEG_W-1:0] bd_fkes_deg;
  input wire bd_fkes_fail;
  input wire bd_fsyn_syn_valid;
  input wire bd_fsyn_syn_nz;
  input wire [LINE_W-1:0] bd_fsyn_dly_sym;
  input wire bd_fsyn_dly_valid;
  input wire bd_fsyn_dly_cw_start;
  input wire [BD_FCOR_OFF_W-1:0] bd_fsyn_dly_cw_off;
  input wire bd_fsyn_dly_cw_marker;
  input wire [LINE_W-1:0] bd_fsyn_raw_sym;
  input wire bd_fsyn_raw_valid;
  input wire bd_fsyn_raw_cw_start;
  input wire [BD_FCOR_OFF_W-1:0] bd_fsyn_raw_cw_off;
  input wire bd_fsyn_raw_cw_marker;
  input wire [BD_LANES * BD_FCOR_STAMP_W-1:0] bd_lane_rx_stamp_shift;
  input wire cfg_bypass;
  input wire [BD_FCOR_WINDOW_W-1:0] cfg_deg_window;
  input wire [BD_FCOR_LEVEL_W-1:0] cfg_deg_set;
  input wire [BD_FCOR_LEVEL_W-1:0] cfg_deg_clr;
  output wire [BD_BEAT_W-1:0] bd_fcor_beat;
  output wire bd_fcor_beat_valid;
  output wire bd_fcor_beat_poison;
  output wire bd_fcor_beat_first;
  output wire bd_fcor_beat_reseed;
  output wire bd_fcor_beat_byp;
  output wire [BD_FCOR_AGE_W-1:0] bd_fcor_beat_age;
  output wire bd_fcor_mk_valid;
  output wire [BD_LANES-1:0] bd_fcor_mk_good;
  output wire bd_fcor_uncorr;
  output wire bd_fcor_byp_valid;
  output wire bd_fcor_byp_bad;
  output wire bd_fcor_ev_corr_cw;
  output wire bd_fcor_ev_uncorr_cw;
  output wire [BD_FCOR_CORR_W-1:0] bd_fcor_ev_corr_sym;
  output wire [BD_FCOR_LANE_SYM_W-1:0] bd_fcor_ev_lane_sym;
  output wire bd_fcor_deg_alarm;

  // Chien search results
  wire ch_valid_s1;
  wire [CHUNK_IDX_W-1:0] ch_chunk_s1;
  wire [BD_FCOR_DEG_W-1:0] ch_deg_s1;
  wire ch_fail_s1;
  wire ch_skip_s1;
  wire ch_bank_s1;
  wire [POS-1:0] ch_root_s1;
  wire [CHUNK_W-1:0] ch_lo_s1;
  wire [CHUNK_W-1:0] ch_wv_s1;

  // Error values and verdicts
  wire fy_valid_s2;
  wire [POS*BD_FCOR_RANK_W-1:0] fy_rank_s2;
  wire [POS-1:0] fy_fits_s2;
  wire [CHUNK_W-1:0] fy_lo_s2;
  wire [CHUNK_W-1:0] fy_wv_s2;
  wire [BD_FCOR_GROUPS*CHUNK_W-1:0] fy_parts;
  reg [CHUNK_W-1:0] fy_wr_data;
  wire fy_wr_en;
  wire fy_wr_bank;
  wire [CHUNK_IDX_W-1:0] fy_wr_chunk;
  wire fy_done;
  wire fy_done_bank;
  wire fy_done_bad;
  wire [BD_FCOR_BANKS-1:0] st_bk_wr_en;
  wire [BD_FCOR_BANKS*BD_FCOR_LINE_IDX_W-1:0] st_bk_line;
  wire [BD_FCOR_BANKS*BD_FCOR_OFF_W-1:0] st_bk_off;
  wire [BD_FCOR_BANKS-1:0] st_bk_use;
  wire [BD_FCOR_BANKS*LINE_W-1:0] bank_err;
  reg [LINE_W-1:0] st_err;
  wire st_bad;

  // Mode control
  wire md_src_raw;
  wire md_kill;
  wire md_nostart;
  wire md_hold;
  wire md_switch;
  wire md_skip;

  // Codeword numbers
  wire sq_kes_bank;
  wire sq_rd_hit;
  wire sq_rd_bank;

  // Beat window
  wire [(bd_fcor_back_lines(SYMS)+1)*LINE_W-1:0] as_window;
  wire [BD_FCOR_CUT_SHIFT_W-1:0] as_shift;
  wire as_standin;

  // Marker beat
  wire bt_mk_fire;
  wire bt_mk_bad;

  bd_fcor_mode u_mode (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_bypass           (cfg_bypass),
      .bd_fsyn_raw_valid    (bd_fsyn_raw_valid),
      .bd_fsyn_raw_cw_start (bd_fsyn_raw_cw_start),
      .bd_fsyn_raw_cw_marker(bd_fsyn_raw_cw_marker),
      .bd_fsyn_dly_valid    (bd_fsyn_dly_valid),
      .bd_fsyn_dly_cw_start (bd_fsyn_dly_cw_start),
      .bd_fsyn_syn_valid    (bd_fsyn_syn_valid),
      .bd_fsyn_syn_nz       (bd_fsyn_syn_nz),
      .bd_fkes_valid        (bd_fkes_valid),
      .bd_fcor_md_src_raw   (md_src_raw),
      .bd_fcor_md_kill      (md_kill),
      .bd_fcor_md_nostart   (md_nostart),
      .bd_fcor_md_hold      (md_hold),
      .bd_fcor_md_switch    (md_switch),
      .bd_fcor_md_skip      (md_skip),
      .bd_fcor_byp_valid    (bd_fcor_byp_valid),
      .bd_fcor_byp_bad      (bd_fcor_byp_bad)
  );

  bd_fcor_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_fsyn_raw_valid   (bd_fsyn_raw_valid),
      .bd_fsyn_raw_cw_start(bd_fsyn_raw_cw_start),
      .bd_fsyn_syn_valid   (bd_fsyn_syn_valid),
      .bd_fkes_valid       (bd_fkes_valid),
      .bd_fsyn_dly_valid   (bd_fsyn_dly_valid),
      .bd_fsyn_dly_cw_start(bd_fsyn_dly_cw_start),
      .bd_fcor_sq_kes_bank (sq_kes_bank),
      .bd_fcor_sq_rd_hit   (sq_rd_hit),
      .bd_fcor_sq_rd_bank  (sq_rd_bank)
  );

  bd_fcor_chien #(
      .SYMS(SYMS)
  ) u_chien (
      .clk                (clk),
      .rst_n              (rst_n),
      .bd_fkes_valid      (bd_fkes_valid),
      .bd_fkes_lambda     (bd_fkes_lambda),
      .bd_fkes_omega      (bd_fkes_omega),
      .bd_fkes_deg        (bd_fkes_deg),
      .bd_fkes_fail       (bd_fkes_fail),
      .bd_fcor_ch_skip    (md_skip),
      .bd_fcor_ch_bank    (sq_kes_bank),
      .bd_fcor_ch_valid_s1(ch_valid_s1),
      .bd_fcor_ch_chunk_s1(ch_chunk_s1),
      .bd_fcor_ch_deg_s1  (ch_deg_s1),
      .bd_fcor_ch_fail_s1 (ch_fail_s1),
      .bd_fcor_ch_skip_s1 (ch_skip_s1),
      .bd_fcor_ch_bank_s1 (ch_bank_s1),
      .bd_fcor_ch_root_s1 (ch_root_s1),
      .bd_fcor_ch_lo_s1   (ch_lo_s1),
      .bd_fcor_ch_wv_s1   (ch_wv_s1)
  );

  bd_fcor_forney #(
      .SYMS(SYMS)
  ) u_forney (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_fcor_ch_valid_s1 (ch_valid_s1),
      .bd_fcor_ch_chunk_s1 (ch_chunk_s1),
      .bd_fcor_ch_deg_s1   (ch_deg_s1),
      .bd_fcor_ch_fail_s1  (ch_fail_s1),
      .bd_fcor_ch_skip_s1  (ch_skip_s1),
      .bd_fcor_ch_bank_s1  (ch_bank_s1),
      .bd_fcor_ch_root_s1  (ch_root_s1),
      .bd_fcor_ch_lo_s1    (ch_lo_s1),
      .bd_fcor_ch_wv_s1    (ch_wv_s1),
      .bd_fcor_fy_valid_s2 (fy_valid_s2),
      .bd_fcor_fy_rank_s2  (fy_rank_s2),
      .bd_fcor_fy_fits_s2  (fy_fits_s2),
      .bd_fcor_fy_lo_s2    (fy_lo_s2),
      .bd_fcor_fy_wv_s2    (fy_wv_s2),
      .bd_fcor_fy_wr_en    (fy_wr_en),
      .bd_fcor_fy_wr_bank  (fy_wr_bank),
      .bd_fcor_fy_wr_chunk (fy_wr_chunk),
      .bd_fcor_fy_done     (fy_done),
      .bd_fcor_fy_done_bank(fy_done_bank),
      .bd_fcor_fy_done_bad (fy_done_bad),
      .bd_fcor_uncorr      (bd_fcor_uncorr),
      .bd_fcor_ev_corr_cw  (bd_fcor_ev_corr_cw),
      .bd_fcor_ev_uncorr_cw(bd_fcor_ev_uncorr_cw),
      .bd_fcor_ev_corr_sym (bd_fcor_ev_corr_sym),
      .bd_fcor_ev_lane_sym (bd_fcor_ev_lane_sym)
  );

  // Form the error values, one group of slots to a module
  genvar group;
  generate
    for (group = 0; group < BD_FCOR_GROUPS; group = group + 1) begin : g_value
      bd_fcor_value #(
          .SYMS (SYMS),
          .FIRST(group * BD_FCOR_GROUP_SLOTS)
      ) u_value (
          .clk                (clk),
          .bd_fcor_fy_valid_s2(fy_valid_s2),
          .bd_fcor_fy_rank_s2 (fy_rank_s2),
          .bd_fcor_fy_fits_s2 (fy_fits_s2),
          .bd_fcor_fy_lo_s2   (fy_lo_s2),
          .bd_fcor_fy_wv_s2   (fy_wv_s2),
          .bd_fcor_fy_part    (fy_parts[group*CHUNK_W+:CHUNK_W])
      );
    end
  endgenerate

  // Merge the groups
  // A position picks at most one slot, so the groups never both drive a bit.
  always @(*) begin : l_merge
    integer index;
    fy_wr_data = {CHUNK_W{1'b0}};
    for (index = 0; index < BD_FCOR_GROUPS; index = index + 1) begin
      fy_wr_data = fy_wr_data | fy_parts[index*CHUNK_W+:CHUNK_W];
    end
  end

  bd_fcor_store #(
      .SYMS(SYMS)
  ) u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_fcor_fy_wr_en    (fy_wr_en),
      .bd_fcor_fy_wr_bank  (fy_wr_bank),
      .bd_fcor_fy_done     (fy_done),
      .bd_fcor_fy_done_bank(fy_done_bank),
      .bd_fcor_fy_done_bad (fy_done_bad),
      .bd_fsyn_dly_valid   (bd_fsyn_dly_valid),
      .bd_fsyn_dly_cw_start(bd_fsyn_dly_cw_start),
      .bd_fsyn_dly_cw_off  (bd_fsyn_dly_cw_off),
      .bd_fcor_sq_rd_hit   (sq_rd_hit),
      .bd_fcor_sq_rd_bank  (sq_rd_bank),
      .bd_fcor_st_bk_wr_en (st_bk_wr_en),
      .bd_fcor_st_bk_line  (st_bk_line),
      .bd_fcor_st_bk_off   (st_bk_off),
      .bd_fcor_st_bk_use   (st_bk_use),
      .bd_fcor_st_bad      (st_bad)
  );

  // Hold the error values of two codewords, one bank each
  genvar bank;
  generate
    for (bank = 0; bank < BD_FCOR_BANKS; bank = bank + 1) begin : g_bank
      bd_fcor_bank #(
          .SYMS(SYMS)
      ) u_bank (
          .clk                (clk),
          .bd_fcor_bk_wr_en   (st_bk_wr_en[bank]),
          .bd_fcor_bk_wr_chunk(fy_wr_chunk),
          .bd_fcor_bk_wr_data (fy_wr_data),
          .bd_fsyn_dly_valid  (bd_fsyn_dly_valid),
          .bd_fcor_bk_line    (st_bk_line[bank*BD_FCOR_LINE_IDX_W+:BD_FCOR_LINE_IDX_W]),
          .bd_fcor_bk_off     (st_bk_off[bank*BD_FCOR_OFF_W+:BD_FCOR_OFF_W]),
          .bd_fcor_bk_use     (st_bk_use[bank]),
          .bd_fcor_bk_err     (bank_err[bank*LINE_W+:LINE_W])
      );
    end
  endgenerate

  // Merge the line patterns of the banks in use
  always @(*) begin : l_pattern
    integer index;
    st_err = {LINE_W{1'b0}};
    for (index = 0; index < BD_FCOR_BANKS; index = index + 1) begin
      st_err = st_err | bank_err[index*LINE_W+:LINE_W];
    end
  end

  bd_fcor_asm #(
      .SYMS(SYMS)
  ) u_asm (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .bd_fcor_st_err        (st_err),
      .bd_fcor_st_bad        (st_bad),
      .bd_fcor_md_src_raw    (md_src_raw),
      .bd_fcor_md_kill       (md_kill),
      .bd_fcor_md_nostart    (md_nostart),
      .bd_fcor_md_hold       (md_hold),
      .bd_fcor_md_switch     (md_switch),
      .bd_lane_rx_stamp_shift(bd_lane_rx_stamp_shift),
      .bd_fcor_as_window     (as_window),
      .bd_fcor_as_shift      (as_shift),
      .bd_fcor_as_standin    (as_standin),
      .bd_fcor_beat_valid    (bd_fcor_beat_valid),
      .bd_fcor_beat_poison   (bd_fcor_beat_poison),
      .bd_fcor_beat_first    (bd_fcor_beat_first),
      .bd_fcor_beat_reseed   (bd_fcor_beat_reseed),
      .bd_fcor_beat_byp      (bd_fcor_beat_byp),
      .bd_fcor_beat_age      (bd_fcor_beat_age),
      .bd_fcor_bt_mk_fire    (bt_mk_fire),
      .bd_fcor_bt_mk_bad     (bt_mk_bad)
  );

  bd_fcor_cut #(
      .SYMS(SYMS)
  ) u_cut (
      .clk               (clk),
      .bd_fcor_as_window (as_window),
      .bd_fcor_as_shift  (as_shift),
      .bd_fcor_as_standin(as_standin),
      .bd_fcor_beat      (bd_fcor_beat)
  );

  bd_fcor_mk u_mk (
      .clk               (clk),
      .rst_n             (rst_n),
      .bd_fcor_bt_mk_fire(bt_mk_fire),
      .bd_fcor_bt_mk_bad (bt_mk_bad),
      .bd_fcor_bt_beat   (bd_fcor_beat),
      .bd_fcor_mk_valid  (bd_fcor_mk_valid),
      .bd_fcor_mk_good   (bd_fcor_mk_good)
  );

  bd_fcor_deg u_deg (
      .clk                (clk),
      .rst_n              (rst_n),
      .bd_fcor_ev_corr_sym(bd_fcor_ev_corr_sym),
      .cfg_deg_window     (cfg_deg_window),
      .cfg_deg_set        (cfg_deg_set),
      .cfg_deg_clr        (cfg_deg_clr),
      .bd_fcor_deg_alarm  (bd_fcor_deg_alarm)
  );

endmodule
