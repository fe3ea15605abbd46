// Statistics counter bank

module bd_csr_stat #(
    parameter integer NUM   = 14,
    parameter integer INC_W = 16
) (
    clk,
    rst_n,
    inc,
    snap_req,
    bd_csr_stat_low,
    bd_csr_stat_high
);

  // Include the map constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NUM*INC_W-1:0] inc;
  input wire [NUM-1:0] snap_req;
  output wire [NUM*BD_APB_DATA_W-1:0] bd_csr_stat_low;
  output wire [NUM*BD_APB_DATA_W-1:0] bd_csr_stat_high;

  localparam integer CNT_W = BD_APB_DATA_W;

  genvar i;
  generate
    for (i = 0; i < NUM; i = i + 1) begin : g_cnt
      reg  [INC_W-1:0] inc_s1;
      reg  [CNT_W-1:0] low_q;
      reg              carry_q;
      reg  [CNT_W-1:0] high_q;
      reg              snap_s1;
      reg  [CNT_W-1:0] snap_q;
      wire [  CNT_W:0] sum;

      // Add the registered events to the low word
      assign sum = {1'b0, low_q} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc_s1};

      // The high word takes the carry one cycle late. A snapshot is taken one
      // cycle after the low-word read, so it sees the carry of the read cycle.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inc_s1  <= {INC_W{1'b0}};
          low_q   <= {CNT_W{1'b0}};
          carry_q <= 1'b0;
          high_q  <= {CNT_W{1'b0}};
          snap_s1 <= 1'b0;
          snap_q  <= {CNT_W{1'b0}};
        end else begin
          inc_s1  <= inc[i*INC_W+:INC_W];
          low_q   <= sum[CNT_W-1:0];
          carry_q <= sum[CNT_W];
          high_q  <= high_q + {{(CNT_W - 1) {1'b0}}, carry_q};
          snap_s1 <= snap_req[i];
          if (snap_s1) begin
            snap_q <= high_q;
          end
        end
      end

      assign bd_csr_stat_low[i*CNT_W+:CNT_W]  = low_q;
      assign bd_csr_stat_high[i*CNT_W+:CNT_W] = snap_q;
    end
  endgenerate

endmodule
