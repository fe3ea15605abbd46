// Key-equation engine

module bd_fkes_engine #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fkes_start,
    bd_fkes_syn_in,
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
  wire [(BD_FKES_STEPS+1)*BD_FKES_ARRAY_W-1:0] delta_chain;
  wire [(BD_FKES_STEPS+1)*BD_FKES_ARRAY_W-1:0] theta_chain;
  wire [(BD_FKES_STEPS+1)*BD_SYM_W-1:0] gamma_chain;
  wire [(BD_FKES_STEPS+1)*BD_FKES_K_W-1:0] k_chain;

  // Load the syndromes and a one in the top cell
  // The first two iterations run from the input port in the arrival cycle, so 30 iterations
  // fit in 15 cycles. This needs bd_fsyn_syn to come straight from flops.
  assign array_init = {{(BD_SYM_W - 1) {1'b0}}, 1'b1, {INIT_ZERO_W{1'b0}}, bd_fkes_syn_in};

  assign delta_chain[BD_FKES_ARRAY_W-1:0] = bd_fkes_start ? array_init : delta;
  assign theta_chain[BD_FKES_ARRAY_W-1:0] = bd_fkes_start ? array_init : theta;
  assign gamma_chain[BD_SYM_W-1:0] = bd_fkes_start ? {{(BD_SYM_W - 1) {1'b0}}, 1'b1} : gamma;
  assign k_chain[BD_FKES_K_W-1:0] = bd_fkes_start ? {BD_FKES_K_W{1'b0}} : bd_fkes_k;

  // Chain the iterations of one cycle
  genvar step;
  generate
    for (step = 0; step < BD_FKES_STEPS; step = step + 1) begin : g_step
      bd_fkes_step #(
          .SYMS(SYMS)
      ) u_step (
          .bd_fkes_delta_in(delta_chain[step*BD_FKES_ARRAY_W+:BD_FKES_ARRAY_W]),
          .bd_fkes_theta_in(theta_chain[step*BD_FKES_ARRAY_W+:BD_FKES_ARRAY_W]),
          .bd_fkes_gamma_in(gamma_chain[step*BD_SYM_W+:BD_SYM_W]),
          .bd_fkes_k_in(k_chain[step*BD_FKES_K_W+:BD_FKES_K_W]),
          .bd_fkes_delta_out(delta_chain[(step+1)*BD_FKES_ARRAY_W+:BD_FKES_ARRAY_W]),
          .bd_fkes_theta_out(theta_chain[(step+1)*BD_FKES_ARRAY_W+:BD_FKES_ARRAY_W]),
          .bd_fkes_gamma_out(gamma_chain[(step+1)*BD_SYM_W+:BD_SYM_W]),
          .bd_fkes_k_out(k_chain[(step+1)*BD_FKES_K_W+:BD_FKES_K_W])
      );
    end
  endgenerate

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
        bd_fkes_k <= k_chain[BD_FKES_STEPS*BD_FKES_K_W+:BD_FKES_K_W];
      end
    end
  end

  // Hold the array and the syndromes
  always @(posedge clk) begin
    if (bd_fkes_start | advance) begin
      delta <= delta_chain[BD_FKES_STEPS*BD_FKES_ARRAY_W+:BD_FKES_ARRAY_W];
      theta <= theta_chain[BD_FKES_STEPS*BD_FKES_ARRAY_W+:BD_FKES_ARRAY_W];
      gamma <= gamma_chain[BD_FKES_STEPS*BD_SYM_W+:BD_SYM_W];
    end
    if (bd_fkes_start) begin
      bd_fkes_syn_hold <= bd_fkes_syn_in;
    end
  end

  // Read the locator from cells t to 2t
  assign bd_fkes_lambda = delta[BD_FKES_LAMBDA_FIRST*BD_SYM_W+:BD_FKES_LAMBDA_W];

endmodule
