// Behavioural RAM model

module bd_ram_model #(
    parameter integer DEPTH  = 32,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 5
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Write port
  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // Registered read port
  always @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

endmodule
