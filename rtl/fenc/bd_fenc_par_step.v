// RS(544,514) parity engine, several steps per beat

module bd_fenc_par_step #(
    parameter integer STEPS = 5
) (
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

  localparam integer PAR_W = BD_FENC_PAR_W;
  localparam integer CHUNK_SYMS = BD_FENC_CHUNK_SYMS;
  localparam integer CHUNK_W = BD_FENC_CHUNK_W;

  // Split the chunk into HI_STEPS wide steps followed by narrow ones
  localparam integer WIDE = (CHUNK_SYMS + STEPS - 1) / STEPS;
  localparam integer NARROW = WIDE - 1;
  localparam integer HI_STEPS = CHUNK_SYMS - STEPS * NARROW;
  localparam integer STEP_W = WIDE * BD_SYM_W;
  localparam integer STEP_CNT_W = $clog2(STEPS + 1);

  // Build g(x) as g_0..g_29, monic
  localparam [PAR_W-1:0] GEN = bd_gf_gen_poly(BD_PAR_SYMS, BD_RS_FCR);

  // Tabulate x^e mod g(x) for e = 30 .. 29 + WIDE, lowest power first
  localparam [CHUNK_SYMS*PAR_W-1:0] REM = bd_fenc_rem_powers(GEN, WIDE);

  // Gather coefficient i of x^(width+29-u) mod g(x) for every step symbol u
  function automatic [STEP_W-1:0] rem_column;
    input integer width;
    input integer i;
    integer u;
    begin
      rem_column = 0;
      for (u = 0; u < width; u = u + 1) begin
        rem_column[10*u+:10] = REM[PAR_W*(width-1-u)+10*i+:10];
      end
    end
  endfunction

  // Align the chunk to the codeword
  wire [CHUNK_W-1:0] chunk = bd_fenc_align(bd_fenc_beat_index, bd_fenc_beat, bd_fenc_beat_tail);

  // Hold the chunk while its steps run
  reg [CHUNK_W+STEP_W-1:0] chunk_q;
  reg [STEP_CNT_W-1:0] step_q;
  reg first_q;
  reg last_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q  <= STEPS[STEP_CNT_W-1:0];
      first_q <= 1'b0;
      last_q  <= 1'b0;
    end else if (bd_fenc_beat_en) begin
      step_q  <= {STEP_CNT_W{1'b0}};
      first_q <= bd_fenc_beat_index == 3'd0;
      last_q  <= bd_fenc_beat_index == 3'd4;
    end else if (step_q != STEPS[STEP_CNT_W-1:0]) begin
      step_q <= step_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (bd_fenc_beat_en) chunk_q <= {{STEP_W{1'b0}}, chunk};
  end

  // Pick the symbols of this step and fold in the running remainder
  wire step_en = step_q != STEPS[STEP_CNT_W-1:0];
  wire step_wide = step_q < HI_STEPS[STEP_CNT_W-1:0];
  wire first_step = first_q && step_q == {STEP_CNT_W{1'b0}};
  wire last_step = last_q && step_q == STEPS[STEP_CNT_W-1:0] - 1'b1;
  reg [STEP_W-1:0] step_syms;
  reg [PAR_W-1:0] rem_q;
  reg [STEP_W-1:0] fold;
  integer s;
  integer u;
  /* verilator lint_off UNUSEDSIGNAL */
  integer base;
  /* verilator lint_on UNUSEDSIGNAL */
  always @* begin
    step_syms = {STEP_W{1'b0}};
    for (s = 0; s < STEPS; s = s + 1) begin
      base = BD_SYM_W * (s * NARROW + (s < HI_STEPS ? s : HI_STEPS));
      if (step_q == s[STEP_CNT_W-1:0]) step_syms = chunk_q[base+:STEP_W];
    end
    for (u = 0; u < WIDE; u = u + 1) begin
      fold[10*u+:10] = step_syms[10*u+:10] ^ (first_step ? 10'd0 : rem_q[10*(BD_PAR_SYMS-1-u)+:10]);
    end
  end

  // Step the remainder by a wide or a narrow step
  wire [PAR_W-1:0] rem_wide;
  wire [PAR_W-1:0] rem_narrow;
  wire [PAR_W-1:0] rem_keep = first_step ? {PAR_W{1'b0}} : rem_q;
  genvar coef;
  genvar b;
  generate
    for (coef = 0; coef < BD_PAR_SYMS; coef = coef + 1) begin : g_coef
      localparam [STEP_W-1:0] WIDE_COLUMN = rem_column(WIDE, coef);
      localparam [STEP_W-1:0] NARROW_COLUMN = rem_column(NARROW, coef);
      for (b = 0; b < BD_SYM_W; b = b + 1) begin : g_bit
        localparam [CHUNK_W-1:0] WIDE_FULL = bd_fenc_mask(
            {{(CHUNK_W - STEP_W) {1'b0}}, WIDE_COLUMN}, WIDE, b
        );
        localparam [CHUNK_W-1:0] NARROW_FULL = bd_fenc_mask(
            {{(CHUNK_W - STEP_W) {1'b0}}, NARROW_COLUMN}, WIDE, b
        );
        localparam [STEP_W-1:0] WIDE_MASK = WIDE_FULL[STEP_W-1:0];
        localparam [STEP_W-1:0] NARROW_MASK = NARROW_FULL[STEP_W-1:0];
        wire wide_shift;
        wire narrow_shift;
        if (coef >= WIDE) begin : g_wide_shift
          assign wide_shift = rem_keep[10*(coef-WIDE)+b];
        end else begin : g_wide_top
          assign wide_shift = 1'b0;
        end
        if (coef >= NARROW) begin : g_narrow_shift
          assign narrow_shift = rem_keep[10*(coef-NARROW)+b];
        end else begin : g_narrow_top
          assign narrow_shift = 1'b0;
        end
        assign rem_wide[10*coef+b]   = wide_shift ^ (^(fold & WIDE_MASK));
        assign rem_narrow[10*coef+b] = narrow_shift ^ (^(fold & NARROW_MASK));
      end
    end
  endgenerate

  // Keep the remainder and publish it after the last step of the last beat
  wire [PAR_W-1:0] rem_next = step_wide ? rem_wide : rem_narrow;
  integer i;
  always @(posedge clk) begin
    if (step_en) rem_q <= rem_next;
    if (step_en && last_step) begin
      for (i = 0; i < BD_PAR_SYMS; i = i + 1) begin
        bd_fenc_parity[10*i+:10] <= rem_next[10*(BD_PAR_SYMS-1-i)+:10];
      end
    end
  end

endmodule
