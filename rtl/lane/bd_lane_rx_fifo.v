// Lane RX deskew delay and bit shift

module bd_lane_rx_fifo (
    clk,
    rst_n,
    word_s1,
    delay,
    shift,
    aligned_s2
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer FIFO_DEPTH = BD_LANE_FIFO_DEPTH;
  localparam integer PTR_W = $clog2(FIFO_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire [BD_LANE_W-1:0] word_s1;
  input wire [BD_LANE_SKEW_W-1:0] delay;
  input wire [BD_LANE_OFF_W-1:0] shift;
  output reg [BD_LANE_W-1:0] aligned_s2;

  // Keep the last words in a circular flop array
  reg [124:0] history[0:FIFO_DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_ptr <= {PTR_W{1'b0}};
    else wr_ptr <= wr_ptr + {{(PTR_W - 1) {1'b0}}, 1'b1};
  end

  always @(posedge clk) begin
    history[wr_ptr] <= word_s1;
  end

  // Read the delayed word, a delay of FIFO_DEPTH reads the slot being overwritten
  wire [PTR_W-1:0] rd_ptr = wr_ptr - delay[PTR_W-1:0];
  wire [124:0] delayed = (delay == 6'd0) ? word_s1 : history[rd_ptr];

  reg  [124:0] delayed_s2;
  always @(posedge clk) begin
    delayed_s2 <= delayed;
  end

  // Shift by 1..125 bits across the last two words
  wire [249:0] pair = {delayed, delayed_s2};
  always @(posedge clk) begin
    aligned_s2 <= pair[{1'b0, shift}+:125];
  end

endmodule
