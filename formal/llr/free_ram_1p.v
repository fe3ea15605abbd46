// Free one-port RAM for equivalence proofs

module bd_ram_1p #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  // Leave the read data undriven, so that the proof makes it an input that both
  // copies share. The request is compared between the copies instead.
  wire [WIDTH-1:0] free_rd_data;
  (* keep *) wire [ADDR_W+WIDTH:0] free_request;

  assign free_request = en ? {wr_en, addr, wr_en ? wr_data : {WIDTH{1'b0}}} : {(ADDR_W + WIDTH + 1) {1'b0}};
  assign rd_data = free_rd_data;

endmodule
