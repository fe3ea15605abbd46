// Encoder parity insertion

module bd_fenc_insert #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fenc_msg_s2,
    bd_fenc_pos_s2,
    bd_fenc_live_s2,
    bd_fenc_start_s2,
    bd_fenc_off_s2,
    bd_fenc_a_par_s2,
    bd_fenc_par_shift_s2,
    bd_fenc_marker_s2,
    bd_fenc_fire_s2,
    bd_fenc_parity,
    bd_fenc_sym,
    bd_fenc_cw_start,
    bd_fenc_cw_off,
    bd_fenc_cw_marker,
    bd_fenc_ts_fire
);

  // Shared includes hold constants for every unit, so unused ones are waived
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fenc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [SYMS*BD_SYM_W-1:0] bd_fenc_msg_s2;
  input wire [BD_FENC_POS_W-1:0] bd_fenc_pos_s2;
  input wire bd_fenc_live_s2;
  input wire bd_fenc_start_s2;
  input wire [BD_FENC_OFF_W-1:0] bd_fenc_off_s2;
  input wire [BD_FENC_CNT_W-1:0] bd_fenc_a_par_s2;
  input wire [BD_FENC_POS_W-1:0] bd_fenc_par_shift_s2;
  input wire bd_fenc_marker_s2;
  input wire [BD_FENC_FIRES_W-1:0] bd_fenc_fire_s2;
  input wire [BD_FENC_PAR_W-1:0] bd_fenc_parity;
  output reg [SYMS*BD_SYM_W-1:0] bd_fenc_sym;
  output reg bd_fenc_cw_start;
  output reg [BD_FENC_OFF_W-1:0] bd_fenc_cw_off;
  output reg bd_fenc_cw_marker;
  output reg [BD_FENC_FIRE_W-1:0] bd_fenc_ts_fire;

  localparam integer LINE_W = SYMS * BD_SYM_W;
  localparam integer PAR_W = BD_FENC_PAR_W;
  localparam integer POS_W = BD_FENC_POS_W;
  localparam integer END_W = BD_FENC_END_W;
  localparam integer CNT_W = BD_FENC_CNT_W;
  localparam [END_W-1:0] MASK_FIRST = BD_MASK_FIRST[END_W-1:0];
  localparam [END_W-1:0] CW_SYMS_W = BD_CW_SYMS[END_W-1:0];
  localparam [END_W-1:0] MSG_SYMS_W = BD_MSG_SYMS[END_W-1:0];

  // Open the gap before codeword B, one symbol-granular shift stage per count bit
  reg [LINE_W-1:0] msg_b;
  integer sh;
  always @* begin
    msg_b = bd_fenc_msg_s2;
    for (sh = 0; sh < CNT_W; sh = sh + 1) begin
      if (bd_fenc_a_par_s2[sh]) msg_b = msg_b << (BD_SYM_W << sh);
    end
  end

  // Move parity symbol i to line position i + 514 - pos
  reg [LINE_W+2*PAR_W-1:0] par_ext;
  always @* begin
    par_ext = {{(LINE_W + PAR_W) {1'b0}}, bd_fenc_parity};
    for (sh = 0; sh < POS_W; sh = sh + 1) begin
      if (bd_fenc_par_shift_s2[sh]) par_ext = par_ext << (BD_SYM_W << sh);
    end
  end
  wire [LINE_W-1:0] par_line = par_ext[PAR_W+:LINE_W];

  // Pick message, parity or codeword B for every position and apply the mask
  reg [LINE_W-1:0] line;
  reg in_b;
  reg in_par;
  reg masked;
  integer k;
  always @* begin
    for (k = 0; k < SYMS; k = k + 1) begin
      in_b = {1'b0, bd_fenc_pos_s2} >= CW_SYMS_W - k[END_W-1:0];
      in_par = !in_b && {1'b0, bd_fenc_pos_s2} >= MSG_SYMS_W - k[END_W-1:0];
      masked = in_b ? {1'b0, bd_fenc_pos_s2} >= CW_SYMS_W + MASK_FIRST - k[END_W-1:0] :
          k >= BD_MASK_FIRST || {1'b0, bd_fenc_pos_s2} >= MASK_FIRST - k[END_W-1:0];
      if (in_b) line[10*k+:10] = msg_b[10*k+:10];
      else if (in_par) line[10*k+:10] = par_line[10*k+:10];
      else line[10*k+:10] = bd_fenc_msg_s2[10*k+:10];
      if (masked) line[10*k+:10] = line[10*k+:10] ^ BD_LINE_MASK;
    end
  end

  // Register the outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fenc_sym <= {LINE_W{1'b0}};
      bd_fenc_cw_start <= 1'b0;
      bd_fenc_cw_off <= 7'd0;
      bd_fenc_cw_marker <= 1'b0;
      bd_fenc_ts_fire <= 2'd0;
    end else begin
      bd_fenc_sym <= bd_fenc_live_s2 ? line : {LINE_W{1'b0}};
      bd_fenc_cw_start <= bd_fenc_start_s2;
      bd_fenc_cw_off <= bd_fenc_start_s2 ? bd_fenc_off_s2 : 7'd0;
      bd_fenc_cw_marker <= bd_fenc_marker_s2;
      bd_fenc_ts_fire <= bd_fenc_fire_s2 > 3'd3 ? 2'd3 : bd_fenc_fire_s2[BD_FENC_FIRE_W-1:0];
    end
  end

endmodule
