// Time counter

module bd_csr_time (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] incr,
    input  wire        load,
    input  wire [79:0] load_value,
    output wire [79:0] bd_csr_time_now
);

  localparam integer LOW_W = 32;
  localparam integer HIGH_W = 48;

  reg  [ LOW_W-1:0] low_q;
  reg  [HIGH_W-1:0] high_q;
  reg  [HIGH_W-1:0] high_next_q;
  wire [   LOW_W:0] sum;
  wire [HIGH_W-1:0] load_high;

  // Add the increment to the low word
  assign sum = {1'b0, low_q} + {1'b0, incr};
  assign load_high = load_value[79:LOW_W];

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
