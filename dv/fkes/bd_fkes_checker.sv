// Key-equation solver checker

module bd_fkes_checker #(
    parameter int SYMS = 100
) (
    clk,
    rst_n,
    bd_fsyn_syn_valid,
    bd_fkes_valid,
    bd_fkes_lambda,
    bd_fkes_omega,
    bd_fkes_deg,
    bd_fkes_fail,
    bd_fkes_next_engine,
    bd_fkes_eng_start,
    bd_fkes_eng_busy,
    bd_fkes_eng_last
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_fkes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic bd_fsyn_syn_valid;
  input logic bd_fkes_valid;
  input logic [BD_FKES_LAMBDA_W-1:0] bd_fkes_lambda;
  input logic [BD_FKES_OMEGA_W-1:0] bd_fkes_omega;
  input logic [BD_FKES_DEG_W-1:0] bd_fkes_deg;
  input logic bd_fkes_fail;
  input logic [BD_FKES_ENGINE_W-1:0] bd_fkes_next_engine;
  input logic [BD_FKES_ENGINES-1:0] bd_fkes_eng_start;
  input logic [BD_FKES_ENGINES-1:0] bd_fkes_eng_busy;
  input logic [BD_FKES_ENGINES-1:0] bd_fkes_eng_last;

  localparam int COUNT_W = 8;
  localparam int COUNT_MAX = 255;
  localparam int MIN_SPACING = BD_CW_SYMS / SYMS;

  int failures = 0;
  logic [COUNT_W-1:0] since_start;
  logic [BD_FKES_LAT-1:0] history;

  // Record recent codewords since reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= COUNT_MAX[COUNT_W-1:0];
      history <= '0;
    end else begin
      history <= {history[BD_FKES_LAT-2:0], bd_fsyn_syn_valid};
      if (bd_fsyn_syn_valid) since_start <= '0;
      else if (since_start != COUNT_MAX[COUNT_W-1:0]) since_start <= since_start + 1'b1;
    end
  end

  // Result exactly BD_FKES_LAT cycles after every codeword
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fsyn_syn_valid |-> ##BD_FKES_LAT bd_fkes_valid)
  else begin
    failures++;
    $display("FAIL checker: no result %0d cycles after a codeword", BD_FKES_LAT);
  end

  // No result without a codeword BD_FKES_LAT cycles before, since reset
  a_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fkes_valid |-> history[BD_FKES_LAT-1])
  else begin
    failures++;
    $display("FAIL checker: result without a codeword %0d cycles before", BD_FKES_LAT);
  end

  // Codewords at least one codeword interval apart, rounded down
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fsyn_syn_valid |-> since_start >= COUNT_W'(MIN_SPACING - 1))
  else begin
    failures++;
    $display("FAIL checker: codewords closer than %0d cycles", MIN_SPACING);
  end

  // Never start an engine that is still iterating
  a_engine_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bd_fkes_eng_start & bd_fkes_eng_busy & ~bd_fkes_eng_last) == '0)
  else begin
    failures++;
    $display("FAIL checker: engine started while busy (start %b busy %b last %b)",
             bd_fkes_eng_start, bd_fkes_eng_busy, bd_fkes_eng_last);
  end

  // One start and one finish at a time
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bd_fkes_eng_start))
  else begin
    failures++;
    $display("FAIL checker: two engines started");
  end

  a_one_last :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bd_fkes_eng_last))
  else begin
    failures++;
    $display("FAIL checker: two engines finished");
  end

  // Engine pointer in range
  a_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fkes_next_engine < BD_FKES_ENGINE_W'(BD_FKES_ENGINES))
  else begin
    failures++;
    $display("FAIL checker: engine pointer %0d", bd_fkes_next_engine);
  end

  // Known control and result
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(bd_fkes_valid))
  else begin
    failures++;
    $display("FAIL checker: valid unknown");
  end

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fkes_valid |-> !$isunknown(
      {bd_fkes_lambda, bd_fkes_omega, bd_fkes_deg, bd_fkes_fail}
  ))
  else begin
    failures++;
    $display("FAIL checker: result unknown");
  end

  // Nonzero Lambda_0 and a degree within t when not failed
  a_lambda0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fkes_valid |-> bd_fkes_lambda[BD_SYM_W-1:0] != '0)
  else begin
    failures++;
    $display("FAIL checker: Lambda_0 is zero");
  end

  a_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fkes_valid && !bd_fkes_fail |-> bd_fkes_deg <= BD_FKES_DEG_W'(BD_FKES_T))
  else begin
    failures++;
    $display("FAIL checker: degree %0d passed", bd_fkes_deg);
  end

  // Back-to-back arrivals reach every engine
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      bd_fsyn_syn_valid ##MIN_SPACING bd_fsyn_syn_valid ##MIN_SPACING bd_fsyn_syn_valid
      ##MIN_SPACING bd_fsyn_syn_valid);

endmodule
