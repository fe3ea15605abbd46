// Reset synchronizer

module bd_sync_reset (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n,
    output wire first_out
);

  reg meta;
  reg sync;
  reg released;
  reg first;

  // Assert at once and release on the second edge
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      meta <= 1'b0;
      sync <= 1'b0;
      released <= 1'b0;
      first <= 1'b0;
    end else begin
      meta <= 1'b1;
      sync <= meta;
      released <= meta;
      first <= meta && !released;
    end
  end

  // Flag the first cycle after release from registers of their own, so that logic
  // acting in that cycle needs no path from the reset net. released copies sync,
  // because sync drives asynchronous resets and must not also be read as data.
  assign rst_out_n = sync;
  assign first_out = first;

endmodule
