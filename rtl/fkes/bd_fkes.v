// Key-equation solver

module bd_fkes #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fsyn_syn_valid,
    bd_fsyn_syn,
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

  input wire clk;
  input wire rst_n;
  input wire bd_fsyn_syn_valid;
  input wire [BD_FKES_SYN_W-1:0] bd_fsyn_syn;
  output wire bd_fkes_valid;
  output wire [BD_FKES_LAMBDA_W-1:0] bd_fkes_lambda;
  output wire [BD_FKES_OMEGA_W-1:0] bd_fkes_omega;
  output wire [BD_FKES_DEG_W-1:0] bd_fkes_deg;
  output wire bd_fkes_fail;

  reg [BD_FKES_ENGINE_W-1:0] bd_fkes_next_engine;
  wire [BD_FKES_ENGINES-1:0] bd_fkes_eng_start;
  // The busy flags are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BD_FKES_ENGINES-1:0] bd_fkes_eng_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BD_FKES_ENGINES-1:0] bd_fkes_eng_last;
  wire [BD_FKES_ENGINES*BD_FKES_LAMBDA_W-1:0] eng_lambda;
  wire [BD_FKES_ENGINES*BD_FKES_SYN_W-1:0] eng_syn;
  wire [BD_FKES_ENGINES*BD_FKES_K_W-1:0] eng_k;
  reg [BD_FKES_LAMBDA_W-1:0] done_lambda;
  reg [BD_FKES_SYN_W-1:0] done_syn;
  reg [BD_FKES_K_W-1:0] done_k;
  integer engine;

  // Hand codewords to the engines in turn
  // Arrivals are at least five cycles apart, so an engine is free again when its turn
  // comes round after 15 cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fkes_next_engine <= {BD_FKES_ENGINE_W{1'b0}};
    end else if (bd_fsyn_syn_valid) begin
      if (bd_fkes_next_engine == BD_FKES_ENGINES[BD_FKES_ENGINE_W-1:0] - 1'b1) begin
        bd_fkes_next_engine <= {BD_FKES_ENGINE_W{1'b0}};
      end else begin
        bd_fkes_next_engine <= bd_fkes_next_engine + 1'b1;
      end
    end
  end

  // Run the engines, each with its chain of iterations
  genvar slot;
  genvar step;
  generate
    for (slot = 0; slot < BD_FKES_ENGINES; slot = slot + 1) begin : g_engine
      wire [(BD_FKES_STEPS+1)*BD_FKES_ARRAY_W-1:0] delta_chain;
      wire [(BD_FKES_STEPS+1)*BD_FKES_ARRAY_W-1:0] theta_chain;
      wire [(BD_FKES_STEPS+1)*BD_SYM_W-1:0] gamma_chain;
      wire [(BD_FKES_STEPS+1)*BD_FKES_K_W-1:0] k_chain;

      assign bd_fkes_eng_start[slot] = bd_fsyn_syn_valid &
          (bd_fkes_next_engine == slot[BD_FKES_ENGINE_W-1:0]);

      bd_fkes_engine #(
          .SYMS(SYMS)
      ) u_engine (
          .clk(clk),
          .rst_n(rst_n),
          .bd_fkes_start(bd_fkes_eng_start[slot]),
          .bd_fkes_syn_in(bd_fsyn_syn),
          .bd_fkes_next_delta(delta_chain[BD_FKES_STEPS*BD_FKES_ARRAY_W+:BD_FKES_ARRAY_W]),
          .bd_fkes_next_theta(theta_chain[BD_FKES_STEPS*BD_FKES_ARRAY_W+:BD_FKES_ARRAY_W]),
          .bd_fkes_next_gamma(gamma_chain[BD_FKES_STEPS*BD_SYM_W+:BD_SYM_W]),
          .bd_fkes_next_k(k_chain[BD_FKES_STEPS*BD_FKES_K_W+:BD_FKES_K_W]),
          .bd_fkes_chain_delta(delta_chain[BD_FKES_ARRAY_W-1:0]),
          .bd_fkes_chain_theta(theta_chain[BD_FKES_ARRAY_W-1:0]),
          .bd_fkes_chain_gamma(gamma_chain[BD_SYM_W-1:0]),
          .bd_fkes_chain_k(k_chain[BD_FKES_K_W-1:0]),
          .bd_fkes_busy(bd_fkes_eng_busy[slot]),
          .bd_fkes_last(bd_fkes_eng_last[slot]),
          .bd_fkes_lambda(eng_lambda[slot*BD_FKES_LAMBDA_W+:BD_FKES_LAMBDA_W]),
          .bd_fkes_syn_hold(eng_syn[slot*BD_FKES_SYN_W+:BD_FKES_SYN_W]),
          .bd_fkes_k(eng_k[slot*BD_FKES_K_W+:BD_FKES_K_W])
      );

      // Chain the iterations of one cycle
      // The steps are placed here rather than in the engine, so that no module is past
      // the layout size at 20 symbols a cycle.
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
    end
  endgenerate

  // Select the engine in its last pass
  always @(*) begin
    done_lambda = {BD_FKES_LAMBDA_W{1'b0}};
    done_syn = {BD_FKES_SYN_W{1'b0}};
    done_k = {BD_FKES_K_W{1'b0}};
    for (engine = 0; engine < BD_FKES_ENGINES; engine = engine + 1) begin
      done_lambda = done_lambda |
          ({BD_FKES_LAMBDA_W{bd_fkes_eng_last[engine]}} &
           eng_lambda[engine*BD_FKES_LAMBDA_W+:BD_FKES_LAMBDA_W]);
      done_syn = done_syn |
          ({BD_FKES_SYN_W{bd_fkes_eng_last[engine]}} & eng_syn[engine*BD_FKES_SYN_W+:BD_FKES_SYN_W]);
      done_k = done_k |
          ({BD_FKES_K_W{bd_fkes_eng_last[engine]}} & eng_k[engine*BD_FKES_K_W+:BD_FKES_K_W]);
    end
  end

  // Form Omega, the length and the verdict
  bd_fkes_finish #(
      .SYMS(SYMS)
  ) u_finish (
      .clk(clk),
      .rst_n(rst_n),
      .bd_fkes_done(|bd_fkes_eng_last),
      .bd_fkes_done_lambda(done_lambda),
      .bd_fkes_done_syn(done_syn),
      .bd_fkes_done_k(done_k),
      .bd_fkes_valid(bd_fkes_valid),
      .bd_fkes_lambda(bd_fkes_lambda),
      .bd_fkes_omega(bd_fkes_omega),
      .bd_fkes_deg(bd_fkes_deg),
      .bd_fkes_fail(bd_fkes_fail)
  );

endmodule
