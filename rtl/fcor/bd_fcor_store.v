// fcor error value bank control

module bd_fcor_store #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fcor_fy_wr_en,
    bd_fcor_fy_wr_bank,
    bd_fcor_fy_done,
    bd_fcor_fy_done_bank,
    bd_fcor_fy_done_bad,
    bd_fsyn_dly_valid,
    bd_fsyn_dly_cw_start,
    bd_fsyn_dly_cw_off,
    bd_fcor_sq_rd_hit,
    bd_fcor_sq_rd_bank,
    bd_fcor_st_bk_wr_en,
    bd_fcor_st_bk_line,
    bd_fcor_st_bk_off,
    bd_fcor_st_bk_use,
    bd_fcor_st_bad
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer M_W = BD_FCOR_LINE_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire bd_fcor_fy_wr_en;
  input wire bd_fcor_fy_wr_bank;
  input wire bd_fcor_fy_done;
  input wire bd_fcor_fy_done_bank;
  input wire bd_fcor_fy_done_bad;
  input wire bd_fsyn_dly_valid;
  input wire bd_fsyn_dly_cw_start;
  input wire [BD_FCOR_OFF_W-1:0] bd_fsyn_dly_cw_off;
  input wire bd_fcor_sq_rd_hit;
  input wire bd_fcor_sq_rd_bank;
  output wire [BD_FCOR_BANKS-1:0] bd_fcor_st_bk_wr_en;
  output wire [BD_FCOR_BANKS*M_W-1:0] bd_fcor_st_bk_line;
  output wire [BD_FCOR_BANKS*BD_FCOR_OFF_W-1:0] bd_fcor_st_bk_off;
  output wire [BD_FCOR_BANKS-1:0] bd_fcor_st_bk_use;
  output wire bd_fcor_st_bad;

  localparam integer LAST_SYM_I = BD_CW_SYMS - 1;
  localparam [10:0] LAST_SYM = LAST_SYM_I[10:0];

  reg  [    BD_FCOR_BANKS-1:0] bank_valid;
  reg  [    BD_FCOR_BANKS-1:0] bank_bad;
  reg  [    BD_FCOR_BANKS-1:0] eng_act;
  reg  [    BD_FCOR_BANKS-1:0] eng_fix;
  reg  [BD_FCOR_BANKS*M_W-1:0] eng_line;
  reg  [  BD_FCOR_BANKS*7-1:0] eng_off;
  wire                         start;
  reg  [    BD_FCOR_BANKS-1:0] cur_act;
  reg  [    BD_FCOR_BANKS-1:0] cur_fix;
  reg  [BD_FCOR_BANKS*M_W-1:0] cur_line;
  reg  [  BD_FCOR_BANKS*7-1:0] cur_off;
  reg  [ BD_FCOR_BANKS*11-1:0] cur_tail;

  assign start = bd_fsyn_dly_valid && bd_fsyn_dly_cw_start && bd_fcor_sq_rd_hit;
  assign bd_fcor_st_bad = !bd_fcor_sq_rd_hit || !bank_valid[bd_fcor_sq_rd_bank] ||
      bank_bad[bd_fcor_sq_rd_bank];

  // Place a codeword starting in this line in its bank's engine
  always @(*) begin : l_engine
    integer k;
    for (k = 0; k < BD_FCOR_BANKS; k = k + 1) begin
      if (start && bd_fcor_sq_rd_bank == k[0]) begin
        cur_act[k]           = 1'b1;
        cur_fix[k]           = bank_valid[k] && !bank_bad[k];
        cur_line[M_W*k+:M_W] = {M_W{1'b0}};
        cur_off[7*k+:7]      = bd_fsyn_dly_cw_off;
      end else begin
        cur_act[k]           = eng_act[k];
        cur_fix[k]           = eng_fix[k];
        cur_line[M_W*k+:M_W] = eng_line[M_W*k+:M_W];
        cur_off[7*k+:7]      = eng_off[7*k+:7];
      end
      cur_tail[11*k+:11] = {6'd0, cur_line[M_W*k+:M_W]} * SYMS[10:0] + SYMS[10:0] - 11'd1 -
          {4'd0, cur_off[7*k+:7]};
    end
  end

  // Drive the banks, which the unit top places
  // Two banks are enough because the codeword after next writes a chunk only after this
  // codeword's last line has been read from it. The bound checker watches this margin.
  genvar k;
  generate
    for (k = 0; k < BD_FCOR_BANKS; k = k + 1) begin : g_bank
      assign bd_fcor_st_bk_wr_en[k] = bd_fcor_fy_wr_en && bd_fcor_fy_wr_bank == k[0];
      assign bd_fcor_st_bk_use[k]   = cur_act[k] && cur_fix[k];
    end
  endgenerate

  assign bd_fcor_st_bk_line = cur_line;
  assign bd_fcor_st_bk_off  = cur_off;

  // Track the banks and the codewords in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid <= {BD_FCOR_BANKS{1'b0}};
      bank_bad   <= {BD_FCOR_BANKS{1'b0}};
    end else begin
      if (start) bank_valid[bd_fcor_sq_rd_bank] <= 1'b0;
      if (bd_fcor_fy_done) begin
        bank_valid[bd_fcor_fy_done_bank] <= 1'b1;
        bank_bad[bd_fcor_fy_done_bank]   <= bd_fcor_fy_done_bad;
      end
    end
  end

  generate
    for (k = 0; k < BD_FCOR_BANKS; k = k + 1) begin : g_engine
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eng_act[k]           <= 1'b0;
          eng_fix[k]           <= 1'b0;
          eng_line[M_W*k+:M_W] <= {M_W{1'b0}};
          eng_off[7*k+:7]      <= 7'd0;
        end else if (bd_fsyn_dly_valid) begin
          eng_fix[k]           <= cur_fix[k];
          eng_line[M_W*k+:M_W] <= cur_line[M_W*k+:M_W] + 1'b1;
          eng_off[7*k+:7]      <= cur_off[7*k+:7];
          eng_act[k]           <= cur_act[k] && cur_tail[11*k+:11] < LAST_SYM;
        end
      end
    end
  endgenerate

endmodule
