// fcor beat cut

module bd_fcor_cut #(
    parameter integer SYMS = 100
) (
    clk,
    bd_fcor_as_window,
    bd_fcor_as_shift,
    bd_fcor_as_standin,
    bd_fcor_beat
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LINE_W = SYMS * BD_SYM_W;
  localparam integer WIN_W = (bd_fcor_back_lines(SYMS) + 1) * LINE_W;
  localparam integer SH_W = BD_FCOR_CUT_SHIFT_W;

  input wire clk;
  input wire [WIN_W-1:0] bd_fcor_as_window;
  input wire [SH_W-1:0] bd_fcor_as_shift;
  input wire bd_fcor_as_standin;
  output reg [BD_BEAT_W-1:0] bd_fcor_beat;

  reg [BD_BEAT_W-1:0] beat_c;

  // Cut the beat out of the line window
  // The largest step goes first, so that each later stage carries only the bits that can
  // still reach the beat.
  always @(*) begin : l_cut
    integer s;
    reg [WIN_W-1:0] window;
    window = bd_fcor_as_window;
    for (s = BD_FCOR_CUT_STEPS - 1; s >= 0; s = s - 1) begin
      if (bd_fcor_as_shift[s]) window = window >> (1 << s);
    end
    beat_c = window[BD_BEAT_W-1:0];
  end

  // Send zeros in place of a stand-in beat
  always @(posedge clk) begin
    bd_fcor_beat <= bd_fcor_as_standin ? {BD_BEAT_W{1'b0}} : beat_c;
  end

endmodule
