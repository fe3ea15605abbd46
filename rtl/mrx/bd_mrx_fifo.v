// MAC receive segment buffer and beat former

module bd_mrx_fifo (
    clk,
    rst_n,
    bd_mrx_delin_seg,
    bd_mrx_delin_count,
    bd_mrx_delin_patch,
    bd_mrx_delin_patch_status,
    bd_mrx_delin_tail_open,
    bd_mrx_delin_pend,
    bd_mrx_delin_carry_ts,
    bd_mrx_delin_pend_start,
    bd_mrx_fifo_valid_s2,
    bd_mrx_fifo_seg_s2,
    bd_mrx_fifo_ts_keep_s1,
    bd_mrx_held_starts,
    bd_mrx_ev_overflow
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SW = BD_MRX_SE_W;
  localparam integer SEG_W = BD_MRX_SEG_W;
  localparam integer CW = SW - SEG_W;
  localparam integer AW = BD_MRX_FIFO_AW;
  localparam integer FILL_W = BD_MRX_FIFO_AW + 1;
  localparam integer SEGS_IN = BD_MRX_BEAT_SEGS;
  localparam integer SEGS = BD_MRX_SEGS;

  // Payload slices, each laid out on its own
  localparam integer SLICES = 8;
  localparam integer SLICE_W = SEG_W / SLICES;

  input wire clk;
  input wire rst_n;

  // segments from delineation
  input wire [SW*SEGS_IN-1:0] bd_mrx_delin_seg;
  input wire [BD_MRX_COUNT_W-1:0] bd_mrx_delin_count;
  input wire bd_mrx_delin_patch;
  input wire [BD_MRX_STATUS_W-1:0] bd_mrx_delin_patch_status;
  input wire bd_mrx_delin_tail_open;
  input wire bd_mrx_delin_pend;
  input wire bd_mrx_delin_carry_ts;
  input wire bd_mrx_delin_pend_start;

  // beat of segments
  output wire bd_mrx_fifo_valid_s2;
  output reg [SW*SEGS-1:0] bd_mrx_fifo_seg_s2;

  // stamps of the beat whose frame starts were kept
  output wire [BD_MRX_STAMPS-1:0] bd_mrx_fifo_ts_keep_s1;

  // frame starts behind delineation that the client bus has still to carry
  output wire [BD_MRX_HELD_W-1:0] bd_mrx_held_starts;
  output wire bd_mrx_ev_overflow;

  // Split the incoming segments into marks and fields, and payload slices
  reg [CW*SEGS_IN-1:0] delin_side;
  reg [SEG_W*SEGS_IN-1:0] delin_data;
  reg [SEGS_IN-1:0] delin_sop;
  integer j;
  integer q;
  always @(*) begin
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      delin_side[CW*j+:CW] = bd_mrx_delin_seg[SW*j+SEG_W+:CW];
      delin_sop[j] = bd_mrx_delin_seg[SW*j+BD_MRX_SE_SOP];
      for (q = 0; q < SLICES; q = q + 1)
      delin_data[SLICE_W*(SEGS_IN*q+j)+:SLICE_W] = bd_mrx_delin_seg[SW*j+SLICE_W*q+:SLICE_W];
    end
  end

  // Control with marks and fields
  wire [     AW-1:0] bd_mrx_fifo_wr_ptr;
  wire [ FILL_W-1:0] bd_mrx_fifo_room;
  wire               bd_mrx_fifo_skip;
  wire               bd_mrx_fifo_carry_drop;
  wire [     AW-1:0] bd_mrx_fifo_rd_ptr;
  wire [ FILL_W-1:0] bd_mrx_fifo_avail;
  wire [   SEGS-1:0] bd_mrx_fifo_read_sop;
  wire [   SEGS-1:0] bd_mrx_fifo_read_eop;
  wire [CW*SEGS-1:0] bd_mrx_fifo_side_s2;

  bd_mrx_fifo_ctrl u_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bd_mrx_delin_side        (delin_side),
      .bd_mrx_delin_count       (bd_mrx_delin_count),
      .bd_mrx_delin_patch       (bd_mrx_delin_patch),
      .bd_mrx_delin_patch_status(bd_mrx_delin_patch_status),
      .bd_mrx_delin_tail_open   (bd_mrx_delin_tail_open),
      .bd_mrx_delin_pend        (bd_mrx_delin_pend),
      .bd_mrx_delin_carry_ts    (bd_mrx_delin_carry_ts),
      .bd_mrx_delin_pend_start  (bd_mrx_delin_pend_start),
      .bd_mrx_fifo_wr_ptr       (bd_mrx_fifo_wr_ptr),
      .bd_mrx_fifo_room         (bd_mrx_fifo_room),
      .bd_mrx_fifo_skip         (bd_mrx_fifo_skip),
      .bd_mrx_fifo_carry_drop   (bd_mrx_fifo_carry_drop),
      .bd_mrx_fifo_rd_ptr       (bd_mrx_fifo_rd_ptr),
      .bd_mrx_fifo_avail        (bd_mrx_fifo_avail),
      .bd_mrx_fifo_read_sop     (bd_mrx_fifo_read_sop),
      .bd_mrx_fifo_read_eop     (bd_mrx_fifo_read_eop),
      .bd_mrx_fifo_valid_s2     (bd_mrx_fifo_valid_s2),
      .bd_mrx_fifo_side_s2      (bd_mrx_fifo_side_s2),
      .bd_mrx_fifo_ts_keep_s1   (bd_mrx_fifo_ts_keep_s1),
      .bd_mrx_held_starts       (bd_mrx_held_starts),
      .bd_mrx_ev_overflow       (bd_mrx_ev_overflow)
  );

  // Payload
  wire [SEG_W*SEGS-1:0] bd_mrx_fifo_data_s2;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      bd_mrx_fifo_data #(
          .WIDTH(SLICE_W)
      ) u_data (
          .clk                   (clk),
          .bd_mrx_delin_data     (delin_data[SLICE_W*SEGS_IN*slice+:SLICE_W*SEGS_IN]),
          .bd_mrx_fifo_wr_ptr    (bd_mrx_fifo_wr_ptr),
          .bd_mrx_fifo_room      (bd_mrx_fifo_room),
          .bd_mrx_delin_sop      (delin_sop),
          .bd_mrx_delin_pend     (bd_mrx_delin_pend),
          .bd_mrx_fifo_skip      (bd_mrx_fifo_skip),
          .bd_mrx_fifo_carry_drop(bd_mrx_fifo_carry_drop),
          .bd_mrx_fifo_rd_ptr    (bd_mrx_fifo_rd_ptr),
          .bd_mrx_fifo_avail     (bd_mrx_fifo_avail),
          .bd_mrx_fifo_read_sop  (bd_mrx_fifo_read_sop),
          .bd_mrx_fifo_read_eop  (bd_mrx_fifo_read_eop),
          .bd_mrx_fifo_data_s2   (bd_mrx_fifo_data_s2[SLICE_W*SEGS*slice+:SLICE_W*SEGS])
      );
    end
  endgenerate

  // Join the payload slices and the fields of every segment
  integer s;
  integer r;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      bd_mrx_fifo_seg_s2[SW*s+SEG_W+:CW] = bd_mrx_fifo_side_s2[CW*s+:CW];
      for (r = 0; r < SLICES; r = r + 1)
      bd_mrx_fifo_seg_s2[SW*s+SLICE_W*r+:SLICE_W] =
          bd_mrx_fifo_data_s2[SLICE_W*(SEGS*r+s)+:SLICE_W];
    end
  end

endmodule
