// Two-flop bit synchronizer

module bd_sync_bit (
    input  wire clk,
    input  wire rst_n,
    input  wire d,
    output wire q
);

  reg meta;
  reg sync;

  // Sample the asynchronous input twice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta <= 1'b0;
      sync <= 1'b0;
    end else begin
      meta <= d;
      sync <= meta;
    end
  end

  assign q = sync;

endmodule
