// Evaluator and length check

module bd_fkes_finish #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fkes_done,
    bd_fkes_done_lambda,
    bd_fkes_done_syn,
    bd_fkes_done_k,
    bd_fkes_valid,
    bd_fkes_lambda,
    bd_fkes_omega,
    bd_fkes_deg,
    bd_fkes_fail
);

  // The shared constant files are included whole, so unused entries are expected.
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_fkes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bd_gf.vh"

  input wire clk;
  input wire rst_n;
  input wire bd_fkes_done;
  input wire [BD_FKES_LAMBDA_W-1:0] bd_fkes_done_lambda;
  input wire [BD_FKES_SYN_W-1:0] bd_fkes_done_syn;
  // The low bit of k is always clear after an even number of iterations.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BD_FKES_K_W-1:0] bd_fkes_done_k;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg bd_fkes_valid;
  output reg [BD_FKES_LAMBDA_W-1:0] bd_fkes_lambda;
  output reg [BD_FKES_OMEGA_W-1:0] bd_fkes_omega;
  output reg [BD_FKES_DEG_W-1:0] bd_fkes_deg;
  output reg bd_fkes_fail;

  reg [BD_FKES_OMEGA_W-1:0] omega;
  reg [BD_SYM_W-1:0] term;
  reg [BD_FKES_DEG_W-1:0] degree;
  wire [BD_FKES_DEG_W-1:0] length;
  wire fail;
  integer coef;
  integer index;
  integer place;

  // Multiply out Omega = S Lambda mod x^15
  // Only the 120 products below x^15 are formed, because Omega of a solvable
  // codeword has degree below the length and the higher terms are zero.
  always @(*) begin
    omega = {BD_FKES_OMEGA_W{1'b0}};
    for (coef = 0; coef < BD_FKES_OMEGAS; coef = coef + 1) begin
      term = {BD_SYM_W{1'b0}};
      for (index = 0; index <= coef; index = index + 1) begin
        term = term ^ bd_gf_mul(
          bd_fkes_done_lambda[index*BD_SYM_W+:BD_SYM_W],
          bd_fkes_done_syn[(coef-index)*BD_SYM_W+:BD_SYM_W]
        );
      end
      omega[coef*BD_SYM_W+:BD_SYM_W] = term;
    end
  end

  // Find the highest nonzero locator coefficient
  always @(*) begin
    degree = {BD_FKES_DEG_W{1'b0}};
    for (place = 1; place < BD_FKES_LAMBDAS; place = place + 1) begin
      if (bd_fkes_done_lambda[place*BD_SYM_W+:BD_SYM_W] != {BD_SYM_W{1'b0}}) begin
        degree = place[BD_FKES_DEG_W-1:0];
      end
    end
  end

  // Recover the length from k, which is 2t - 2L after the last iteration
  assign length = BD_FKES_T[BD_FKES_DEG_W-1:0] - bd_fkes_done_k[BD_FKES_K_W-1:1];
  assign fail   = (length > BD_FKES_T[BD_FKES_DEG_W-1:0]) | (degree != length);

  // Register the result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fkes_valid <= 1'b0;
      bd_fkes_lambda <= {BD_FKES_LAMBDA_W{1'b0}};
      bd_fkes_omega <= {BD_FKES_OMEGA_W{1'b0}};
      bd_fkes_deg <= {BD_FKES_DEG_W{1'b0}};
      bd_fkes_fail <= 1'b0;
    end else begin
      bd_fkes_valid <= bd_fkes_done;
      if (bd_fkes_done) begin
        bd_fkes_lambda <= bd_fkes_done_lambda;
        bd_fkes_omega <= omega;
        bd_fkes_deg <= length;
        bd_fkes_fail <= fail;
      end
    end
  end

endmodule
