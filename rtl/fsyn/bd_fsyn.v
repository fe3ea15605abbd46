// Syndrome unit and codeword buffer

module bd_fsyn #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_lane_rx_sym,
    bd_lane_rx_valid,
    bd_lane_rx_cw_start,
    bd_lane_rx_cw_off,
    bd_lane_rx_cw_marker,
    bd_fsyn_syn_valid,
    bd_fsyn_syn,
    bd_fsyn_syn_nz,
    bd_fsyn_syn_marker,
    bd_fsyn_raw_sym,
    bd_fsyn_raw_valid,
    bd_fsyn_raw_cw_start,
    bd_fsyn_raw_cw_off,
    bd_fsyn_raw_cw_marker,
    bd_fsyn_dly_sym,
    bd_fsyn_dly_valid,
    bd_fsyn_dly_cw_start,
    bd_fsyn_dly_cw_off,
    bd_fsyn_dly_cw_marker
);

  // Shared includes hold constants for every unit, so unused ones are waived
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_fkes.vh"
  `include "bd_fsyn.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [SYMS*BD_SYM_W-1:0] bd_lane_rx_sym;
  input wire bd_lane_rx_valid;
  input wire bd_lane_rx_cw_start;
  input wire [BD_FSYN_OFF_W-1:0] bd_lane_rx_cw_off;
  input wire bd_lane_rx_cw_marker;
  output wire bd_fsyn_syn_valid;
  output wire [BD_FSYN_SYN_W-1:0] bd_fsyn_syn;
  output wire bd_fsyn_syn_nz;
  output wire bd_fsyn_syn_marker;
  output reg [SYMS*BD_SYM_W-1:0] bd_fsyn_raw_sym;
  output reg bd_fsyn_raw_valid;
  output reg bd_fsyn_raw_cw_start;
  output reg [BD_FSYN_OFF_W-1:0] bd_fsyn_raw_cw_off;
  output reg bd_fsyn_raw_cw_marker;
  output wire [SYMS*BD_SYM_W-1:0] bd_fsyn_dly_sym;
  output wire bd_fsyn_dly_valid;
  output wire bd_fsyn_dly_cw_start;
  output wire [BD_FSYN_OFF_W-1:0] bd_fsyn_dly_cw_off;
  output wire bd_fsyn_dly_cw_marker;

  localparam integer LINE_W = SYMS * BD_SYM_W;
  localparam integer CHUNK_SYMS = BD_FSYN_CHUNK_SYMS;
  localparam integer CHUNK_W = CHUNK_SYMS * BD_SYM_W;
  localparam integer WIN_BASE = 2 * SYMS - CHUNK_SYMS + 1;
  localparam integer WIN_W = (CHUNK_SYMS + SYMS - 1) * BD_SYM_W;
  localparam integer BUF_D = BD_FSYN_CWBUF_D;
  localparam integer BUF_W = LINE_W + 10;
  localparam integer BUF_ADDR_W = $clog2(BUF_D);
  localparam [9:0] LINE_SYMS = SYMS[9:0];

  // Place the line in its codewords. Codeword A holds position 0 and B starts at cw_off.
  wire       start = bd_lane_rx_valid && bd_lane_rx_cw_start;
  wire       start_at_zero = start && bd_lane_rx_cw_off == 7'd0;
  reg  [9:0] pos_q;
  reg        synced_q;
  reg        marker_q;
  wire       a_known = start_at_zero || synced_q;
  wire       a_marker = start_at_zero ? bd_lane_rx_cw_marker : marker_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= 10'd0;
      synced_q <= 1'b0;
      marker_q <= 1'b0;
    end else if (!bd_lane_rx_valid) begin
      synced_q <= 1'b0;
    end else if (start) begin
      pos_q <= LINE_SYMS - {3'd0, bd_lane_rx_cw_off};
      synced_q <= 1'b1;
      marker_q <= bd_lane_rx_cw_marker;
    end else begin
      pos_q <= pos_q + LINE_SYMS;
    end
  end

  // Remove the line mask, comparing the position against constants
  wire [31:0] pos_i = {22'd0, pos_q};
  wire [31:0] off_i = {25'd0, bd_lane_rx_cw_off};
  reg [LINE_W-1:0] line;
  reg masked;
  integer k;
  always @* begin
    for (k = 0; k < SYMS; k = k + 1) begin
      if (start && off_i <= k) masked = k >= BD_MASK_FIRST && off_i <= k - BD_MASK_FIRST;
      else masked = k >= BD_MASK_FIRST || (!start_at_zero && pos_i >= BD_MASK_FIRST - k);
      line[10*k+:10] = bd_lane_rx_sym[10*k+:10] ^ (masked ? BD_LINE_MASK : 10'd0);
    end
  end

  // Find the chunk that ends in the next line, if that line starts no codeword.
  // A line with a codeword start at cw_off ends the last chunk at cw_off - 1, and one
  // starting at position 0 can only end the first chunk.
  reg next_hit;
  reg next_first;
  reg next_last;
  reg [31:0] next_end;
  integer c;
  integer end_sym;
  always @* begin
    next_hit   = 1'b0;
    next_first = 1'b0;
    next_last  = 1'b0;
    next_end   = 32'd0;
    for (c = 0; c < BD_FSYN_CHUNKS; c = c + 1) begin
      end_sym = CHUNK_SYMS * (c + 1) - BD_FSYN_PAD - 1;
      if (start ? off_i + end_sym >= SYMS && off_i + end_sym <= 2 * SYMS - 1 :
                  pos_i + SYMS <= end_sym && pos_i + 2 * SYMS - 1 >= end_sym) begin
        next_hit   = 1'b1;
        next_first = c == 0;
        next_last  = c == BD_FSYN_CHUNKS - 1;
        next_end   = next_end | end_sym;
      end
    end
  end

  reg next_hit_q;
  reg next_first_q;
  reg next_last_q;
  reg [6:0] next_end_q;
  wire [31:0] next_line_pos = start ? SYMS - off_i : pos_i + SYMS;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] next_offset = next_end - next_line_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_hit_q   <= 1'b0;
      next_first_q <= 1'b0;
      next_last_q  <= 1'b0;
      next_end_q   <= 7'd0;
    end else begin
      next_hit_q   <= next_hit;
      next_first_q <= next_first;
      next_last_q  <= next_last;
      next_end_q   <= next_offset[6:0];
    end
  end

  // Choose the chunk that ends in this line
  localparam integer FIRST_END = CHUNK_SYMS - BD_FSYN_PAD - 1;
  localparam [6:0] FIRST_END_POS = FIRST_END[6:0];
  wire chunk_hit = start_at_zero ? FIRST_END < SYMS : start ? 1'b1 : next_hit_q;
  wire chunk_first = start_at_zero || (!start && next_first_q);
  wire chunk_last = start ? !start_at_zero : next_last_q;
  wire [6:0] chunk_end = start_at_zero ? FIRST_END_POS :
      start ? bd_lane_rx_cw_off - 7'd1 : next_end_q;

  // Cut the chunk from the last three lines. No chunk reaches the start of the oldest line.
  reg [LINE_W-1:0] line_old_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*LINE_W-1:0] window = {line, bd_fsyn_raw_sym, line_old_q};
  wire [WIN_W-1:0] window_tail = window[WIN_BASE*BD_SYM_W+:WIN_W];
  reg [WIN_W-1:0] window_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CHUNK_W-1:0] chunk;
  integer sh;
  always @* begin
    window_shift = window_tail;
    for (sh = 0; sh < 7; sh = sh + 1) begin
      if (chunk_end[sh]) window_shift = window_shift >> (BD_SYM_W << sh);
    end
    chunk = window_shift[CHUNK_W-1:0];
    if (chunk_first) chunk[BD_FSYN_PAD*BD_SYM_W-1:0] = {(BD_FSYN_PAD * BD_SYM_W) {1'b0}};
  end

  reg [CHUNK_W-1:0] chunk_s1;
  reg chunk_en_s1;
  reg chunk_first_s1;
  reg chunk_last_s1;
  reg chunk_marker_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_en_s1 <= 1'b0;
      chunk_first_s1 <= 1'b0;
      chunk_last_s1 <= 1'b0;
      chunk_marker_s1 <= 1'b0;
      bd_fsyn_raw_valid <= 1'b0;
      bd_fsyn_raw_cw_start <= 1'b0;
      bd_fsyn_raw_cw_off <= 7'd0;
      bd_fsyn_raw_cw_marker <= 1'b0;
    end else begin
      chunk_en_s1 <= bd_lane_rx_valid && a_known && chunk_hit;
      chunk_first_s1 <= chunk_first;
      chunk_last_s1 <= chunk_last;
      chunk_marker_s1 <= a_marker;
      bd_fsyn_raw_valid <= bd_lane_rx_valid;
      bd_fsyn_raw_cw_start <= start;
      bd_fsyn_raw_cw_off <= bd_lane_rx_cw_off;
      bd_fsyn_raw_cw_marker <= start && bd_lane_rx_cw_marker;
    end
  end

  always @(posedge clk) begin
    chunk_s1 <= chunk;
    bd_fsyn_raw_sym <= line;
    line_old_q <= bd_fsyn_raw_sym;
  end

  // Accumulate syndromes
  bd_fsyn_syn #(
      .CHUNK_SYMS(CHUNK_SYMS)
  ) u_syn (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_fsyn_chunk_en    (chunk_en_s1),
      .bd_fsyn_chunk_first (chunk_first_s1),
      .bd_fsyn_chunk_last  (chunk_last_s1),
      .bd_fsyn_chunk_marker(chunk_marker_s1),
      .bd_fsyn_chunk       (chunk_s1),
      .bd_fsyn_syn_valid   (bd_fsyn_syn_valid),
      .bd_fsyn_syn         (bd_fsyn_syn),
      .bd_fsyn_syn_nz      (bd_fsyn_syn_nz),
      .bd_fsyn_syn_marker  (bd_fsyn_syn_marker)
  );

  // Step the buffer addresses, reading BUF_D - 1 lines behind the write
  reg [BUF_ADDR_W-1:0] buf_wr_addr_q;
  reg [BUF_ADDR_W-1:0] buf_fill_q;
  reg buf_primed_q;
  wire [BUF_ADDR_W-1:0] buf_rd_addr = buf_wr_addr_q == BUF_D[BUF_ADDR_W-1:0] - 1'b1 ?
      {BUF_ADDR_W{1'b0}} : buf_wr_addr_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_addr_q <= {BUF_ADDR_W{1'b0}};
      buf_fill_q <= {BUF_ADDR_W{1'b0}};
      buf_primed_q <= 1'b0;
    end else begin
      buf_wr_addr_q <= buf_rd_addr;
      if (!buf_primed_q) buf_fill_q <= buf_fill_q + 1'b1;
      if (buf_fill_q == BUF_D[BUF_ADDR_W-1:0] - 1'b1) buf_primed_q <= 1'b1;
    end
  end

  // Delay every line by exactly BUF_D cycles
  wire [BUF_W-1:0] buf_rd_data;
  bd_ram_1r1w #(
      .DEPTH (BUF_D),
      .WIDTH (BUF_W),
      .ADDR_W(BUF_ADDR_W)
  ) u_cwbuf (
      .clk(clk),
      .wr_en(1'b1),
      .wr_addr(buf_wr_addr_q),
      .wr_data({
        bd_lane_rx_cw_marker, bd_lane_rx_cw_off, bd_lane_rx_cw_start, bd_lane_rx_valid, line
      }),
      .rd_en(1'b1),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // Hide stale lines until the buffer has been written through once
  assign bd_fsyn_dly_sym = buf_rd_data[LINE_W-1:0];
  assign bd_fsyn_dly_valid = buf_primed_q && buf_rd_data[LINE_W];
  assign bd_fsyn_dly_cw_start = buf_primed_q && buf_rd_data[LINE_W+1];
  assign bd_fsyn_dly_cw_off = buf_primed_q ? buf_rd_data[LINE_W+2+:7] : 7'd0;
  assign bd_fsyn_dly_cw_marker = buf_primed_q && buf_rd_data[LINE_W+9];

endmodule
