// Syndrome accumulator

module bd_fsyn_syn #(
    parameter integer CHUNK_SYMS = 109
) (
    clk,
    rst_n,
    bd_fsyn_chunk_en,
    bd_fsyn_chunk_first,
    bd_fsyn_chunk_last,
    bd_fsyn_chunk_marker,
    bd_fsyn_chunk,
    bd_fsyn_syn_valid,
    bd_fsyn_syn,
    bd_fsyn_syn_nz,
    bd_fsyn_syn_marker
);

  // Shared includes hold constants for every unit, so unused ones are waived
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bd_fsyn_chunk_en;
  input wire bd_fsyn_chunk_first;
  input wire bd_fsyn_chunk_last;
  input wire bd_fsyn_chunk_marker;
  input wire [CHUNK_SYMS*BD_SYM_W-1:0] bd_fsyn_chunk;
  output reg bd_fsyn_syn_valid;
  output reg [BD_PAR_SYMS*BD_SYM_W-1:0] bd_fsyn_syn;
  output reg bd_fsyn_syn_nz;
  output reg bd_fsyn_syn_marker;

  localparam integer CHUNK_W = CHUNK_SYMS * BD_SYM_W;
  localparam integer SYN_W = BD_PAR_SYMS * BD_SYM_W;

  // Weight alpha^(j(CHUNK_SYMS-1-k)) of chunk symbol k for syndrome j
  function automatic [CHUNK_W-1:0] syn_column;
    input integer j;
    reg [BD_SYM_W-1:0] step;
    reg [BD_SYM_W-1:0] c;
    integer k;
    begin
      step = bd_gf_alpha_pow(j);
      c = 10'd1;
      for (k = CHUNK_SYMS - 1; k >= 0; k = k - 1) begin
        syn_column[10*k+:10] = c;
        c = bd_gf_mul(c, step);
      end
    end
  endfunction

  // Select the chunk bits that feed bit u of one syndrome
  function automatic [CHUNK_W-1:0] syn_mask;
    input [CHUNK_W-1:0] column;
    input [3:0] u;
    reg [BD_SYM_W-1:0] c;
    reg [BD_SYM_W-1:0] bits;
    integer k;
    integer t;
    begin
      syn_mask = {CHUNK_W{1'b0}};
      for (k = 0; k < CHUNK_SYMS; k = k + 1) begin
        c = column[10*k+:10];
        for (t = 0; t < BD_SYM_W; t = t + 1) begin
          bits[t] = c[u];
          c = {c[8:0], 1'b0} ^ (c[9] ? BD_GF_POLY[9:0] : 10'd0);
        end
        syn_mask = syn_mask | ({{(CHUNK_W - BD_SYM_W) {1'b0}}, bits} << (10 * k));
      end
    end
  endfunction

  function automatic [BD_SYM_W-1:0] mulc_mask;
    input [BD_SYM_W-1:0] constant;
    input [3:0] u;
    reg [BD_SYM_W-1:0] c;
    integer t;
    begin
      c = constant;
      for (t = 0; t < BD_SYM_W; t = t + 1) begin
        mulc_mask[t] = c[u];
        c = {c[8:0], 1'b0} ^ (c[9] ? BD_GF_POLY[9:0] : 10'd0);
      end
    end
  endfunction

  // Weigh the chunk and step the running syndromes one chunk on
  reg  [SYN_W-1:0] acc_q;
  wire [SYN_W-1:0] acc_next;

  genvar j;
  genvar u;
  generate
    for (j = 1; j <= BD_PAR_SYMS; j = j + 1) begin : g_syn
      localparam [CHUNK_W-1:0] COLUMN = syn_column(j);
      localparam [BD_SYM_W-1:0] STEP = bd_gf_alpha_pow(j * CHUNK_SYMS);
      wire [BD_SYM_W-1:0] acc = acc_q[10*(j-1)+:10];
      for (u = 0; u < BD_SYM_W; u = u + 1) begin : g_bit
        localparam [CHUNK_W-1:0] MASK = syn_mask(COLUMN, u);
        localparam [BD_SYM_W-1:0] STEP_MASK = mulc_mask(STEP, u);
        wire chunk_sum = ^(bd_fsyn_chunk & MASK);
        wire acc_step = ^(acc & STEP_MASK);
        assign acc_next[10*(j-1)+u] = chunk_sum ^ (acc_step & !bd_fsyn_chunk_first);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (bd_fsyn_chunk_en) acc_q <= acc_next;
    if (bd_fsyn_chunk_en && bd_fsyn_chunk_last) bd_fsyn_syn <= acc_next;
  end

  // Publish after the last chunk of a codeword
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fsyn_syn_valid <= 1'b0;
      bd_fsyn_syn_nz <= 1'b0;
      bd_fsyn_syn_marker <= 1'b0;
    end else begin
      bd_fsyn_syn_valid <= bd_fsyn_chunk_en && bd_fsyn_chunk_last;
      if (bd_fsyn_chunk_en && bd_fsyn_chunk_last) begin
        bd_fsyn_syn_nz <= |acc_next;
        bd_fsyn_syn_marker <= bd_fsyn_chunk_marker;
      end
    end
  end

endmodule
