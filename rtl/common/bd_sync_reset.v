// Reset synchronizer

module bd_sync_reset (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg meta;
  reg sync;

  // Assert at once and release on the second edge
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      meta <= 1'b0;
      sync <= 1'b0;
    end else begin
      meta <= 1'b1;
      sync <= meta;
    end
  end

  assign rst_out_n = sync;

endmodule
