// Gray pointer pair

module bd_cdc_ptr #(
    parameter integer AW = 3
) (
    input  wire          wr_clk,
    input  wire          wr_rst_n,
    input  wire          wr_inc,
    output wire [AW-1:0] wr_addr,
    output wire          wr_full,
    output wire [  AW:0] wr_level,
    input  wire          rd_clk,
    input  wire          rd_rst_n,
    input  wire          rd_inc,
    output wire [AW-1:0] rd_addr,
    output wire [  AW:0] rd_fill
);

  localparam integer PW = AW + 1;

  // Convert Gray to binary
  function automatic [PW-1:0] gray_to_bin;
    input [PW-1:0] gray;
    integer i;
    begin
      gray_to_bin[PW-1] = gray[PW-1];
      for (i = PW - 2; i >= 0; i = i - 1) gray_to_bin[i] = gray_to_bin[i+1] ^ gray[i];
    end
  endfunction

  // Write pointer
  reg  [PW-1:0] wr_bin;
  reg  [PW-1:0] wr_gray;
  wire [PW-1:0] rd_gray_sync;
  wire [PW-1:0] wr_bin_next = wr_bin + 1'b1;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin  <= {PW{1'b0}};
      wr_gray <= {PW{1'b0}};
    end else if (wr_inc) begin
      wr_bin  <= wr_bin_next;
      wr_gray <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  wire [PW-1:0] wr_used = wr_bin - gray_to_bin(rd_gray_sync);

  assign wr_addr  = wr_bin[AW-1:0];
  assign wr_full  = wr_used[AW];
  assign wr_level = wr_used;

  // Read pointer
  reg  [PW-1:0] rd_bin;
  reg  [PW-1:0] rd_gray;
  wire [PW-1:0] wr_gray_sync;
  wire [PW-1:0] rd_bin_next = rd_bin + 1'b1;

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin  <= {PW{1'b0}};
      rd_gray <= {PW{1'b0}};
    end else if (rd_inc) begin
      rd_bin  <= rd_bin_next;
      rd_gray <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

  assign rd_addr = rd_bin[AW-1:0];
  assign rd_fill = gray_to_bin(wr_gray_sync) - rd_bin;

  // Cross each pointer bit
  genvar i;
  generate
    for (i = 0; i < PW; i = i + 1) begin : g_sync
      bd_sync_bit u_rd_to_wr (
          .clk  (wr_clk),
          .rst_n(wr_rst_n),
          .d    (rd_gray[i]),
          .q    (rd_gray_sync[i])
      );
      bd_sync_bit u_wr_to_rd (
          .clk  (rd_clk),
          .rst_n(rd_rst_n),
          .d    (wr_gray[i]),
          .q    (wr_gray_sync[i])
      );
    end
  endgenerate

endmodule
