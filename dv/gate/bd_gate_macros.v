// ASAP7 RAM macro models
`timescale 1ps / 1fs

// One-port RAM, read before write
module bd_gate_ram_1p #(
    parameter integer WORDS = 64,
    parameter integer BITS = 64,
    parameter integer ADDR_W = 6
) (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [ADDR_W-1:0] addr_in,
    input wire [BITS-1:0] wd_in,
    output reg [BITS-1:0] rd_out
);
  reg [BITS-1:0] mem[0:WORDS-1];
  integer i;

  // The output holds while the macro is disabled. An unknown enable or address
  // makes the read unknown, and a write at an unknown address spoils every word.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || ^addr_in === 1'bx) begin
        rd_out <= {BITS{1'bx}};
        if (we_in !== 1'b0) for (i = 0; i < WORDS; i = i + 1) mem[i] <= {BITS{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
        if (we_in === 1'b1) mem[addr_in] <= wd_in;
        else if (we_in !== 1'b0) mem[addr_in] <= {BITS{1'bx}};
      end
    end
  end
endmodule

// Register file, one read and one write port with a bit mask
module bd_gate_ram_1r1w #(
    parameter integer WORDS = 64,
    parameter integer BITS = 64,
    parameter integer ADDR_W = 6
) (
    input wire rclk,
    input wire ren_in,
    input wire [ADDR_W-1:0] raddr_in,
    output reg [BITS-1:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [ADDR_W-1:0] waddr_in,
    input wire [BITS-1:0] wdata_in,
    input wire [BITS-1:0] wmask_in
);
  reg [BITS-1:0] mem[0:WORDS-1];
  integer i;

  // Read
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= {BITS{1'bx}};
  end

  // Write the bits whose mask bit is set
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || ^waddr_in === 1'bx) begin
        for (i = 0; i < WORDS; i = i + 1) mem[i] <= {BITS{1'bx}};
      end else begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end
    end
  end
endmodule

module fakeram7_64x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  bd_gate_ram_1p #(
      .WORDS(64),
      .BITS(256),
      .ADDR_W(6)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_128x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [6:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);
  bd_gate_ram_1p #(
      .WORDS(128),
      .BITS(64),
      .ADDR_W(7)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  bd_gate_ram_1p #(
      .WORDS(256),
      .BITS(256),
      .ADDR_W(8)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeregfile_32x46 (
    input wire rclk,
    input wire ren_in,
    input wire [4:0] raddr_in,
    output wire [45:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [4:0] waddr_in,
    input wire [45:0] wdata_in,
    input wire [45:0] wmask_in
);
  bd_gate_ram_1r1w #(
      .WORDS(32),
      .BITS(46),
      .ADDR_W(5)
  ) u_ram (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_64x64 (
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output wire [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);
  bd_gate_ram_1r1w #(
      .WORDS(64),
      .BITS(64),
      .ADDR_W(6)
  ) u_ram (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_128x64 (
    input wire rclk,
    input wire ren_in,
    input wire [6:0] raddr_in,
    output wire [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);
  bd_gate_ram_1r1w #(
      .WORDS(128),
      .BITS(64),
      .ADDR_W(7)
  ) u_ram (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule
