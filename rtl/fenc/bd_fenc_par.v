// RS(544,514) parity engine

module bd_fenc_par (
    clk,
    rst_n,
    bd_fenc_beat_en,
    bd_fenc_beat_index,
    bd_fenc_beat,
    bd_fenc_beat_tail,
    bd_fenc_parity
);

  // Shared includes hold constants for every unit, so unused ones are waived
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fenc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bd_fenc_beat_en;
  input wire [BD_FENC_INDEX_W-1:0] bd_fenc_beat_index;
  input wire [BD_BEAT_W-1:0] bd_fenc_beat;
  input wire [BD_FENC_TAIL_W-1:0] bd_fenc_beat_tail;
  output reg [BD_FENC_PAR_W-1:0] bd_fenc_parity;

  localparam integer PAR_W = 300;
  localparam integer CHUNK_W = BD_FENC_CHUNK_W;
  localparam integer CHUNK_SYMS = BD_FENC_CHUNK_SYMS;
  localparam integer FB_W = BD_FENC_PAR_W;

  // Build g(x) as g_0..g_29, monic
  localparam [PAR_W-1:0] GEN = bd_gf_gen_poly(BD_PAR_SYMS, BD_RS_FCR);

  // Tabulate x^30 .. x^132 mod g(x); chunk symbol k meets x^(132-k)
  localparam [CHUNK_SYMS*PAR_W-1:0] REM = bd_fenc_rem_powers(GEN, CHUNK_SYMS);

  // Gather coefficient i of every chunk symbol constant
  function automatic [CHUNK_W-1:0] rem_column;
    input integer i;
    integer k;
    begin
      for (k = 0; k < CHUNK_SYMS; k = k + 1) begin
        rem_column[10*k+:10] = REM[PAR_W*(CHUNK_SYMS-1-k)+10*i+:10];
      end
    end
  endfunction

  // Align the chunk to the codeword
  wire [CHUNK_W-1:0] chunk = bd_fenc_align(bd_fenc_beat_index, bd_fenc_beat, bd_fenc_beat_tail);

  // Reduce the chunk symbols that do not meet the feedback
  wire [  PAR_W-1:0] fwd;
  reg  [  PAR_W-1:0] fwd_s1;
  reg  [   FB_W-1:0] low_s1;
  reg                en_s1;
  reg                first_s1;
  reg                last_s1;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1 <= 1'b0;
    end else begin
      en_s1 <= bd_fenc_beat_en;
      first_s1 <= bd_fenc_beat_index == 3'd0;
      last_s1 <= bd_fenc_beat_index == 3'd4;
    end
  end

  always @(posedge clk) begin
    fwd_s1 <= fwd;
    low_s1 <= chunk[FB_W-1:0];
  end

  // Fold the running remainder into the leading chunk symbols
  reg [PAR_W-1:0] rem_q;
  reg [FB_W-1:0] fold;
  wire [PAR_W-1:0] rem_next;
  integer k;
  always @* begin
    for (k = 0; k < BD_PAR_SYMS; k = k + 1) begin
      fold[10*k+:10] = low_s1[10*k+:10] ^ (first_s1 ? 10'd0 : rem_q[10*(BD_PAR_SYMS-1-k)+:10]);
    end
  end

  // Apply the constant multipliers, one XOR tree per remainder bit
  genvar coef;
  genvar u;
  generate
    for (coef = 0; coef < BD_PAR_SYMS; coef = coef + 1) begin : g_coef
      localparam [CHUNK_W-1:0] COLUMN = rem_column(coef);
      for (u = 0; u < BD_SYM_W; u = u + 1) begin : g_bit
        localparam [CHUNK_W-1:0] MASK = bd_fenc_mask(COLUMN, CHUNK_SYMS, u);
        assign fwd[10*coef+u] = ^(chunk[CHUNK_W-1:FB_W] & MASK[CHUNK_W-1:FB_W]);
        assign rem_next[10*coef+u] = fwd_s1[10*coef+u] ^ (^(fold & MASK[FB_W-1:0]));
      end
    end
  endgenerate

  // Keep the remainder and publish it after the last beat
  integer i;
  always @(posedge clk) begin
    if (en_s1) rem_q <= rem_next;
    if (en_s1 && last_s1) begin
      for (i = 0; i < BD_PAR_SYMS; i = i + 1) begin
        bd_fenc_parity[10*i+:10] <= rem_next[10*(BD_PAR_SYMS-1-i)+:10];
      end
    end
  end

endmodule
