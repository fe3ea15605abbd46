// PRBS31 word step

module bd_lane_prbs31 (
    hist,
    word,
    hist_next
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BD_LANE_PRBS_W-1:0] hist;
  output wire [BD_LANE_W-1:0] word;
  output wire [BD_LANE_PRBS_W-1:0] hist_next;

  // Extend the history by one lane word, b[n] = b[n-28] ^ b[n-31]
  reg [BD_LANE_PRBS_W+BD_LANE_W-1:0] ext;
  integer i;
  always @(*) begin
    ext = {(BD_LANE_PRBS_W + BD_LANE_W) {1'b0}};
    ext[BD_LANE_PRBS_W-1:0] = hist;
    for (i = 0; i < BD_LANE_W; i = i + 1) begin
      ext[BD_LANE_PRBS_W+i] = ext[i+3] ^ ext[i];
    end
  end

  assign word = ext[BD_LANE_PRBS_W+:BD_LANE_W];
  assign hist_next = ext[BD_LANE_W+:BD_LANE_PRBS_W];

endmodule
