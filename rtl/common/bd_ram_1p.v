// One-port RAM wrapper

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

`ifdef BD_ASAP7_MACROS
  localparam integer USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  // Pick the one-port macro by depth
  localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
  localparam integer MACRO_WIDTH = (MACRO_DEPTH == 128) ? 64 : 256;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  generate
    if (USE_MACRO != 0) begin : g_macro
      wire [   COLS*MACRO_WIDTH-1:0] wr_data_pad;
      wire [   COLS*MACRO_WIDTH-1:0] bank_rd_data[0:BANKS-1];
      wire [BANK_W+MACRO_ADDR_W-1:0] addr_ext;
      reg  [             BANK_W-1:0] rd_bank_q;

      assign wr_data_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      assign addr_ext = {{(BANK_W + MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};

      // Track the bank of the pending read for the output select
      always @(posedge clk) begin
        if (en && !wr_en) rd_bank_q <= addr_ext[MACRO_ADDR_W+:BANK_W];
      end

      genvar bank;
      genvar col;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_en;
        assign bank_en = en && (BANKS == 1 || addr_ext[MACRO_ADDR_W+:BANK_W] == bank);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (wr_en),
                .addr_in(addr_ext[MACRO_ADDR_W-1:0]),
                .wd_in  (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (wr_en),
                .addr_in(addr_ext[MACRO_ADDR_W-1:0]),
                .wd_in  (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (wr_en),
                .addr_in(addr_ext[MACRO_ADDR_W-1:0]),
                .wd_in  (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      assign rd_data = bank_rd_data[rd_bank_q][WIDTH-1:0];
    end else begin : g_model
      // Reads and writes share one address, so a write cycle returns no data
      bd_ram_model #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_model (
          .clk    (clk),
          .wr_en  (en && wr_en),
          .wr_addr(addr),
          .wr_data(wr_data),
          .rd_en  (en && !wr_en),
          .rd_addr(addr),
          .rd_data(rd_data)
      );
    end
  endgenerate

endmodule
