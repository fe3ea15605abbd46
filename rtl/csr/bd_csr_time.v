// Time counter

module bd_csr_time (
    clk,
    rst_n,
    incr,
    load,
    load_value,
    bd_csr_time_now
);

  // Include the map constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_TIME_INCR_VALUE_W-1:0] incr;
  input wire load;
  input wire [BD_TIME_W-1:0] load_value;
  output wire [BD_TIME_W-1:0] bd_csr_time_now;

  localparam integer LOW_W = BD_TIME_INCR_VALUE_W;
  localparam integer HIGH_W = BD_TIME_W - LOW_W;

  reg  [ LOW_W-1:0] low_q;
  reg  [HIGH_W-1:0] high_q;
  reg  [HIGH_W-1:0] high_next_q;
  wire [   LOW_W:0] sum;
  wire [HIGH_W-1:0] load_high;

  // Add the increment to the low word
  assign sum = {1'b0, low_q} + {1'b0, incr};
  assign load_high = load_value[BD_TIME_W-1:LOW_W];

  // Keep the high word plus one ready so the carry only selects
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q       <= {LOW_W{1'b0}};
      high_q      <= {HIGH_W{1'b0}};
      high_next_q <= {{(HIGH_W - 1) {1'b0}}, 1'b1};
    end else if (load) begin
      low_q       <= load_value[LOW_W-1:0];
      high_q      <= load_high;
      high_next_q <= load_high + {{(HIGH_W - 1) {1'b0}}, 1'b1};
    end else begin
      low_q <= sum[LOW_W-1:0];
      if (sum[LOW_W]) begin
        high_q      <= high_next_q;
        high_next_q <= high_next_q + {{(HIGH_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign bd_csr_time_now = {high_q, low_q};

endmodule
