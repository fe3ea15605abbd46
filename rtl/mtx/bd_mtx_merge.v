// MAC transmit list size and fix-up words

module bd_mtx_merge (
    clk,
    rst_n,
    bd_mtx_group_valid_s2,
    bd_mtx_group_off_s2,
    bd_mtx_group_total_s2,
    bd_mtx_group_fix_valid_s2,
    bd_mtx_group_fix_seg_s2,
    bd_mtx_group_fix_word_s2,
    bd_mtx_merge_valid_s3,
    bd_mtx_merge_count_s3,
    bd_mtx_merge_fix_valid_s3,
    bd_mtx_merge_fix_word_s3
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEGS = BD_MTX_SEGS;

  input wire clk;
  input wire rst_n;

  // list size and frame ends
  input wire bd_mtx_group_valid_s2;
  input wire [SEGS*BD_MTX_OFF_W-1:0] bd_mtx_group_off_s2;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_group_total_s2;
  input wire [BD_MTX_FIXES-1:0] bd_mtx_group_fix_valid_s2;
  input wire [BD_MTX_FIXES*BD_MTX_SEG_IDX_W-1:0] bd_mtx_group_fix_seg_s2;
  input wire [BD_MTX_FIXES*BD_MTX_OFF_W-1:0] bd_mtx_group_fix_word_s2;

  // list size and fix-up words
  output reg bd_mtx_merge_valid_s3;
  output reg [BD_MTX_OFF_W-1:0] bd_mtx_merge_count_s3;
  output reg [BD_MTX_FIXES-1:0] bd_mtx_merge_fix_valid_s3;
  output reg [BD_MTX_FIXES*BD_MTX_OFF_W-1:0] bd_mtx_merge_fix_word_s3;

  // Move the fix-ups to list positions
  wire [BD_MTX_OFF_W-1:0] range_lo[0:SEGS-1];

  genvar g;
  generate
    for (g = 0; g < SEGS; g = g + 1) begin : g_range
      assign range_lo[g] = bd_mtx_group_off_s2[BD_MTX_OFF_W*g+:BD_MTX_OFF_W];
    end
  endgenerate

  wire [BD_MTX_OFF_W-1:0] fix_word_0 = bd_mtx_group_fix_word_s2[BD_MTX_OFF_W*0+:BD_MTX_OFF_W] +
      range_lo[bd_mtx_group_fix_seg_s2[BD_MTX_SEG_IDX_W*0+:BD_MTX_SEG_IDX_W]];
  wire [BD_MTX_OFF_W-1:0] fix_word_1 = bd_mtx_group_fix_word_s2[BD_MTX_OFF_W*1+:BD_MTX_OFF_W] +
      range_lo[bd_mtx_group_fix_seg_s2[BD_MTX_SEG_IDX_W*1+:BD_MTX_SEG_IDX_W]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_mtx_merge_valid_s3     <= 1'b0;
      bd_mtx_merge_count_s3     <= {BD_MTX_OFF_W{1'b0}};
      bd_mtx_merge_fix_valid_s3 <= {BD_MTX_FIXES{1'b0}};
      bd_mtx_merge_fix_word_s3  <= {(BD_MTX_FIXES * BD_MTX_OFF_W) {1'b0}};
    end else begin
      bd_mtx_merge_valid_s3 <= bd_mtx_group_valid_s2;
      bd_mtx_merge_count_s3 <= bd_mtx_group_valid_s2 ? bd_mtx_group_total_s2 : {BD_MTX_OFF_W{1'b0}};
      bd_mtx_merge_fix_valid_s3 <= bd_mtx_group_valid_s2 ? bd_mtx_group_fix_valid_s2 : {BD_MTX_FIXES{1'b0}};
      bd_mtx_merge_fix_word_s3 <= {fix_word_1, fix_word_0};
    end
  end

endmodule
