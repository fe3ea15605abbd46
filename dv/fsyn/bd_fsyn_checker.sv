// Syndrome unit and codeword buffer checker

module bd_fsyn_checker #(
    parameter int SYMS   = 100,
    parameter int BUF_D  = 32,
    parameter int ADDR_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic bd_lane_rx_valid,
    input logic bd_lane_rx_cw_start,
    input logic [6:0] bd_lane_rx_cw_off,
    input logic bd_fsyn_syn_valid,
    input logic bd_fsyn_dly_valid,
    input logic bd_fsyn_dly_cw_start,
    input logic buf_wr_en,
    input logic buf_rd_en,
    input logic [ADDR_W-1:0] buf_wr_addr,
    input logic [ADDR_W-1:0] buf_rd_addr
);
  localparam int CW_SYMS = 544;
  localparam int SYN_LAT = 2;

  // Find the lines that complete a codeword whose start was seen
  int   pos;
  logic synced;
  int   cycles;
  logic cw_end;
  always_comb begin
    cw_end = 1'b0;
    if (bd_lane_rx_valid && bd_lane_rx_cw_start && bd_lane_rx_cw_off != 0) cw_end = synced;
    else if (bd_lane_rx_valid && !bd_lane_rx_cw_start) cw_end = synced && pos + SYMS == CW_SYMS;
    else if (bd_lane_rx_valid && bd_lane_rx_cw_off == 0) cw_end = SYMS == CW_SYMS;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos <= 0;
      synced <= 1'b0;
      cycles <= 0;
    end else begin
      cycles <= cycles + 1;
      if (!bd_lane_rx_valid) synced <= 1'b0;
      else if (bd_lane_rx_cw_start) begin
        synced <= 1'b1;
        pos <= SYMS - int'(bd_lane_rx_cw_off);
      end else pos <= pos + SYMS;
    end
  end

  // Syndromes follow the last line of each codeword at a fixed latency
  a_syn_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles > SYN_LAT |-> bd_fsyn_syn_valid == $past(
      cw_end, SYN_LAT
  ));

  // The buffer writes one line and reads one line every cycle
  a_buf_one_each :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_en && buf_rd_en);

  // The read address trails the write address by BUF_D - 1 lines
  a_buf_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(buf_rd_addr) == ((int'(buf_wr_addr) + 1 == BUF_D) ? 0 : int'(buf_wr_addr) + 1));

  // Buffered flags come out exactly BUF_D cycles later
  logic [BUF_D-1:0] valid_hist;
  logic [BUF_D-1:0] start_hist;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_hist <= '0;
      start_hist <= '0;
    end else begin
      valid_hist <= {valid_hist[BUF_D-2:0], bd_lane_rx_valid};
      start_hist <= {start_hist[BUF_D-2:0], bd_lane_rx_cw_start};
    end
  end

  a_buf_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles >= BUF_D |-> bd_fsyn_dly_valid == valid_hist[BUF_D-1] &&
                          bd_fsyn_dly_cw_start == start_hist[BUF_D-1]);

  // Nothing leaves the buffer before it has been written through once
  a_buf_primed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles < BUF_D |-> !bd_fsyn_dly_valid && !bd_fsyn_dly_cw_start);
endmodule
