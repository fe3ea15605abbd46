// One-read one-write RAM wrapper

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

`ifdef BD_ASAP7_MACROS
  localparam integer USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  // Pick the register-file macro by depth
  localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  generate
    if (USE_MACRO != 0) begin : g_macro
      wire [   COLS*MACRO_WIDTH-1:0] wr_data_pad;
      wire [   COLS*MACRO_WIDTH-1:0] bank_rd_data[0:BANKS-1];
      wire [BANK_W+MACRO_ADDR_W-1:0] wr_addr_ext;
      wire [BANK_W+MACRO_ADDR_W-1:0] rd_addr_ext;
      reg  [             BANK_W-1:0] rd_bank_q;

      assign wr_data_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      assign wr_addr_ext = {{(BANK_W + MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      assign rd_addr_ext = {{(BANK_W + MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};

      // Track the bank of the pending read for the output select
      always @(posedge clk) begin
        if (rd_en) rd_bank_q <= rd_addr_ext[MACRO_ADDR_W+:BANK_W];
      end

      genvar bank;
      genvar col;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_wr_en;
        wire bank_rd_en;
        assign bank_wr_en = wr_en && (BANKS == 1 || wr_addr_ext[MACRO_ADDR_W+:BANK_W] == bank);
        assign bank_rd_en = rd_en && (BANKS == 1 || rd_addr_ext[MACRO_ADDR_W+:BANK_W] == bank);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (bank_rd_en),
                .wen_in   (bank_wr_en),
                .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
                .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (bank_rd_en),
                .wen_in   (bank_wr_en),
                .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
                .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (bank_rd_en),
                .wen_in   (bank_wr_en),
                .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
                .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      assign rd_data = bank_rd_data[rd_bank_q][WIDTH-1:0];
    end else begin : g_model
      bd_ram_model #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_model (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end
  endgenerate

endmodule
