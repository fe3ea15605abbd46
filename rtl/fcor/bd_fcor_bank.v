// fcor error value bank

module bd_fcor_bank #(
    parameter integer SYMS = 100
) (
    clk,
    bd_fcor_bk_wr_en,
    bd_fcor_bk_wr_chunk,
    bd_fcor_bk_wr_data,
    bd_fsyn_dly_valid,
    bd_fcor_bk_line,
    bd_fcor_bk_off,
    bd_fcor_bk_use,
    bd_fcor_bk_err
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
  localparam integer M_W = BD_FCOR_LINE_IDX_W;

  input wire clk;
  input wire bd_fcor_bk_wr_en;
  input wire [CHUNK_IDX_W-1:0] bd_fcor_bk_wr_chunk;
  input wire [CHUNK_W-1:0] bd_fcor_bk_wr_data;
  input wire bd_fsyn_dly_valid;
  input wire [M_W-1:0] bd_fcor_bk_line;
  input wire [BD_FCOR_OFF_W-1:0] bd_fcor_bk_off;
  input wire bd_fcor_bk_use;
  output reg [LINE_W-1:0] bd_fcor_bk_err;

  localparam integer CW_W = BD_CW_SYMS * BD_SYM_W;
  localparam integer LINES = (BD_CW_SYMS + SYMS - 1) / SYMS;
  localparam integer PAD_W = LINES * LINE_W;
  localparam integer STEPS = 5;
  localparam integer GROUP_W = 4 * BD_SYM_W;

  reg [  CW_W-1:0] bank_data;
  reg [LINE_W-1:0] cur;
  reg [LINE_W-1:0] prev_data;

  // Write one chunk of error values
  always @(posedge clk) begin : l_write
    integer c;
    for (c = 0; c < CHUNKS; c = c + 1) begin
      if (bd_fcor_bk_wr_en && bd_fcor_bk_wr_chunk == c[CHUNK_IDX_W-1:0]) begin
        bank_data[CHUNK_W*c+:CHUNK_W] <= bd_fcor_bk_wr_data;
      end
    end
  end

  // Select the current line of the codeword
  always @(*) begin : l_select
    integer i;
    reg [PAD_W-1:0] padded;
    padded = {{(PAD_W - CW_W) {1'b0}}, bank_data};
    cur = {LINE_W{1'b0}};
    for (i = 0; i < LINES; i = i + 1) begin
      cur = cur | (padded[LINE_W*i+:LINE_W] & {LINE_W{bd_fcor_bk_line == i[M_W-1:0]}});
    end
  end

  // Keep the line of the last valid cycle as the older line of the pair
  always @(posedge clk) begin
    if (bd_fsyn_dly_valid) prev_data <= cur;
  end

  // Align the codeword to its offset in the line
  always @(*) begin : l_align
    integer s;
    reg [2*LINE_W-1:0] pair;
    reg [BD_FCOR_OFF_W-1:0] shift;
    pair  = {cur, bd_fcor_bk_line == {M_W{1'b0}} ? {LINE_W{1'b0}} : prev_data};
    shift = SYMS[BD_FCOR_OFF_W-1:0] - bd_fcor_bk_off;
    for (s = 0; s < STEPS; s = s + 1) begin
      if (shift[s+2]) pair = pair >> (GROUP_W << s);
    end
    bd_fcor_bk_err = bd_fcor_bk_use ? pair[LINE_W-1:0] : {LINE_W{1'b0}};
  end

endmodule
