// Free one-read one-write RAM for equivalence proofs

module bd_ram_1r1w #(
    parameter integer DEPTH  = 32,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Share the read data between the copies and compare the requests
  wire [WIDTH-1:0] free_rd_data;
  (* keep *) wire [2*ADDR_W+WIDTH+1:0] free_request;

  assign free_request = {
    wr_en,
    wr_en ? wr_addr : {ADDR_W{1'b0}},
    wr_en ? wr_data : {WIDTH{1'b0}},
    rd_en,
    rd_en ? rd_addr : {ADDR_W{1'b0}}
  };
  assign rd_data = free_rd_data;

endmodule
