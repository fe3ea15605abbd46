// Reformulated Berlekamp-Massey iteration

module bd_fkes_step #(
    parameter integer SYMS = 100
) (
    bd_fkes_delta_in,
    bd_fkes_theta_in,
    bd_fkes_gamma_in,
    bd_fkes_k_in,
    bd_fkes_delta_out,
    bd_fkes_theta_out,
    bd_fkes_gamma_out,
    bd_fkes_k_out
);

  // The shared constant files are included whole, so unused entries are expected.
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_fkes.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bd_gf.vh"

  input wire [BD_FKES_ARRAY_W-1:0] bd_fkes_delta_in;
  input wire [BD_FKES_ARRAY_W-1:0] bd_fkes_theta_in;
  input wire [BD_SYM_W-1:0] bd_fkes_gamma_in;
  input wire [BD_FKES_K_W-1:0] bd_fkes_k_in;
  output wire [BD_FKES_ARRAY_W-1:0] bd_fkes_delta_out;
  output wire [BD_FKES_ARRAY_W-1:0] bd_fkes_theta_out;
  output wire [BD_SYM_W-1:0] bd_fkes_gamma_out;
  output wire [BD_FKES_K_W-1:0] bd_fkes_k_out;

  wire [BD_SYM_W-1:0] discrepancy;
  wire [BD_FKES_ARRAY_W-1:0] delta_shift;
  wire swap;

  // Take the discrepancy from cell 0
  assign discrepancy = bd_fkes_delta_in[BD_SYM_W-1:0];
  assign delta_shift = {{BD_SYM_W{1'b0}}, bd_fkes_delta_in[BD_FKES_ARRAY_W-1:BD_SYM_W]};

  // Update every cell
  genvar position;
  generate
    for (position = 0; position < BD_FKES_CELLS; position = position + 1) begin : g_cell
      assign bd_fkes_delta_out[position*BD_SYM_W+:BD_SYM_W] = bd_gf_mul(
          bd_fkes_gamma_in, delta_shift[position*BD_SYM_W+:BD_SYM_W]
      ) ^ bd_gf_mul(
          discrepancy, bd_fkes_theta_in[position*BD_SYM_W+:BD_SYM_W]
      );
    end
  endgenerate

  // Keep the shifted array when the length grows
  assign swap = (discrepancy != {BD_SYM_W{1'b0}}) & ~bd_fkes_k_in[BD_FKES_K_W-1];
  assign bd_fkes_theta_out = swap ? delta_shift : bd_fkes_theta_in;
  assign bd_fkes_gamma_out = swap ? discrepancy : bd_fkes_gamma_in;
  assign bd_fkes_k_out = swap ? ~bd_fkes_k_in : bd_fkes_k_in + 1'b1;

endmodule
