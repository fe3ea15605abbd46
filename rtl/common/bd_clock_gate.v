// Clock gate

module bd_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg latch_en;

  // Latch the enable while the clock is low
  // The latch is the gate cell model, so the inferred-latch warning is waived.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) latch_en = en | test_en;
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & latch_en;

endmodule
