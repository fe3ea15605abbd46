// Key-equation engine

module bd_fkes_engine #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fkes_start,
    bd_fkes_syn_in,
    bd_fkes_next_delta,
    bd_fkes_next_theta,
    bd_fkes_next_gamma,
    bd_fkes_next_k,
    bd_fkes_chain_delta,
    bd_fkes_chain_theta,
    bd_fkes_chain_gamma,
    bd_fkes_chain_k,
    bd_fkes_busy,
    bd_fkes_last,
    bd_fkes_lambda,
    bd_fkes_syn_hold,
    bd_fkes_k
);

  // The shared constant files are included whole, so unused entries are expected.
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_fkes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bd_fkes_start;
  input wire [BD_FKES_SYN_W-1:0] bd_fkes_syn_in;
  input wire [BD_FKES_ARRAY_W-1:0] bd_fkes_next_delta;
  input wire [BD_FKES_ARRAY_W-1:0] bd_fkes_next_theta;
  input wire [BD_SYM_W-1:0] bd_fkes_next_gamma;
  input wire [BD_FKES_K_W-1:0] bd_fkes_next_k;
  output wire [BD_FKES_ARRAY_W-1:0] bd_fkes_chain_delta;
  output wire [BD_FKES_ARRAY_W-1:0] bd_fkes_chain_theta;
  output wire [BD_SYM_W-1:0] bd_fkes_chain_gamma;
  output wire [BD_FKES_K_W-1:0] bd_fkes_chain_k;
  output reg bd_fkes_busy;
  output wire bd_fkes_last;
  output wire [BD_FKES_LAMBDA_W-1:0] bd_fkes_lambda;
  output reg [BD_FKES_SYN_W-1:0] bd_fkes_syn_hold;
  output reg [BD_FKES_K_W-1:0] bd_fkes_k;

  localparam integer INIT_ZERO_W = BD_FKES_ARRAY_W - BD_SYM_W - BD_FKES_SYN_W;

  reg [BD_FKES_ARRAY_W-1:0] delta;
  reg [BD_FKES_ARRAY_W-1:0] theta;
  reg [BD_SYM_W-1:0] gamma;
  reg [BD_FKES_PASS_W-1:0] pass;
  wire advance;
  wire [BD_FKES_ARRAY_W-1:0] array_init;

  // Load the syndromes and a one in the top cell
  // The first iterations run from the input port in the arrival cycle, so 30 iterations
  // fit in 15 cycles. This needs bd_fsyn_syn to come straight from flops.
  assign array_init = {{(BD_SYM_W - 1) {1'b0}}, 1'b1, {INIT_ZERO_W{1'b0}}, bd_fkes_syn_in};

  // Feed the step chain
  assign bd_fkes_chain_delta = bd_fkes_start ? array_init : delta;
  assign bd_fkes_chain_theta = bd_fkes_start ? array_init : theta;
  assign bd_fkes_chain_gamma = bd_fkes_start ? {{(BD_SYM_W - 1) {1'b0}}, 1'b1} : gamma;
  assign bd_fkes_chain_k = bd_fkes_start ? {BD_FKES_K_W{1'b0}} : bd_fkes_k;

  // Track the pass count
  assign bd_fkes_last = bd_fkes_busy & (pass == BD_FKES_PASSES[BD_FKES_PASS_W-1:0]);
  assign advance = bd_fkes_busy & ~bd_fkes_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fkes_busy <= 1'b0;
      pass <= {BD_FKES_PASS_W{1'b0}};
      bd_fkes_k <= {BD_FKES_K_W{1'b0}};
    end else begin
      if (bd_fkes_start) begin
        bd_fkes_busy <= 1'b1;
        pass <= {{(BD_FKES_PASS_W - 1) {1'b0}}, 1'b1};
      end else if (bd_fkes_last) begin
        bd_fkes_busy <= 1'b0;
      end else if (bd_fkes_busy) begin
        pass <= pass + 1'b1;
      end
      if (bd_fkes_start | advance) begin
        bd_fkes_k <= bd_fkes_next_k;
      end
    end
  end

  // Hold the array and the syndromes
  always @(posedge clk) begin
    if (bd_fkes_start | advance) begin
      delta <= bd_fkes_next_delta;
      theta <= bd_fkes_next_theta;
      gamma <= bd_fkes_next_gamma;
    end
    if (bd_fkes_start) begin
      bd_fkes_syn_hold <= bd_fkes_syn_in;
    end
  end

  // Read the locator from cells t to 2t
  assign bd_fkes_lambda = delta[BD_FKES_LAMBDA_FIRST*BD_SYM_W+:BD_FKES_LAMBDA_W];

endmodule
