// RS(544,514) parity engine

module bd_fenc_par (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          bd_fenc_beat_en,
    input  wire [   2:0] bd_fenc_beat_index,
    input  wire [1027:0] bd_fenc_beat,
    input  wire [   7:0] bd_fenc_beat_tail,
    output reg  [ 299:0] bd_fenc_parity
);

  // Shared includes hold constants for every unit, so unused ones are waived
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fenc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PAR_W = 300;
  localparam integer CHUNK_W = BD_FENC_CHUNK_W;
  localparam integer CHUNK_SYMS = BD_FENC_CHUNK_SYMS;
  localparam integer FB_W = BD_FENC_PAR_W;
  localparam integer TOP_POWER = CHUNK_SYMS + BD_PAR_SYMS - 1;

  // Build g(x) as g_0..g_29, monic
  localparam [PAR_W-1:0] GEN = bd_gf_gen_poly(BD_PAR_SYMS, BD_RS_FCR);

  // Tabulate x^(132-k) mod g(x) for chunk symbol k
  function automatic [CHUNK_SYMS*PAR_W-1:0] rem_table;
    input [PAR_W-1:0] g;
    reg [PAR_W-1:0] v;
    reg [BD_SYM_W-1:0] top;
    integer e;
    integer i;
    begin
      rem_table = 0;
      v = g;
      for (e = BD_PAR_SYMS; e <= TOP_POWER; e = e + 1) begin
        rem_table[PAR_W*(TOP_POWER-e)+:PAR_W] = v;
        top = v[PAR_W-1-:10];
        v = {v[PAR_W-11:0], 10'd0};
        for (i = 0; i < BD_PAR_SYMS; i = i + 1) begin
          v[10*i+:10] = v[10*i+:10] ^ bd_gf_mul(top, g[10*i+:10]);
        end
      end
    end
  endfunction

  localparam [CHUNK_SYMS*PAR_W-1:0] REM = rem_table(GEN);

  // Gather coefficient i of every chunk symbol constant
  function automatic [CHUNK_W-1:0] rem_column;
    input integer i;
    integer k;
    begin
      for (k = 0; k < CHUNK_SYMS; k = k + 1) begin
        rem_column[10*k+:10] = REM[PAR_W*k+10*i+:10];
      end
    end
  endfunction

  // Select the chunk bits that feed bit u of one remainder coefficient
  function automatic [CHUNK_W-1:0] enc_mask;
    input [CHUNK_W-1:0] column;
    input [3:0] u;
    reg [BD_SYM_W-1:0] c;
    reg [BD_SYM_W-1:0] bits;
    integer k;
    integer t;
    begin
      enc_mask = {CHUNK_W{1'b0}};
      for (k = 0; k < CHUNK_SYMS; k = k + 1) begin
        c = column[10*k+:10];
        for (t = 0; t < BD_SYM_W; t = t + 1) begin
          bits[t] = c[u];
          c = {c[8:0], 1'b0} ^ (c[9] ? BD_GF_POLY[9:0] : 10'd0);
        end
        enc_mask = enc_mask | ({{(CHUNK_W - BD_SYM_W) {1'b0}}, bits} << (10 * k));
      end
    end
  endfunction

  // Align the chunk to the codeword, carrying the tail of the previous beat
  reg [CHUNK_W-1:0] chunk;
  always @* begin
    case (bd_fenc_beat_index)
      3'd0: chunk = {bd_fenc_beat[1019:0], 10'd0};
      3'd1: chunk = {bd_fenc_beat[1021:0], bd_fenc_beat_tail[7:0]};
      3'd2: chunk = {bd_fenc_beat[1023:0], bd_fenc_beat_tail[7:2]};
      3'd3: chunk = {bd_fenc_beat[1025:0], bd_fenc_beat_tail[7:4]};
      default: chunk = {bd_fenc_beat[1027:0], bd_fenc_beat_tail[7:6]};
    endcase
  end

  // Reduce the chunk symbols that do not meet the feedback
  wire [PAR_W-1:0] fwd;
  reg  [PAR_W-1:0] fwd_s1;
  reg  [ FB_W-1:0] low_s1;
  reg              en_s1;
  reg              first_s1;
  reg              last_s1;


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
        localparam [CHUNK_W-1:0] MASK = enc_mask(COLUMN, u);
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
