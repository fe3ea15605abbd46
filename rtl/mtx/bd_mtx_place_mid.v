// MAC transmit list words 12 to 23

module bd_mtx_place_mid (
    clk,
    bd_mtx_group_data_s2,
    bd_mtx_group_first_s2,
    bd_mtx_group_start_s2,
    bd_mtx_group_mark_s2,
    bd_mtx_group_nd_s2,
    bd_mtx_group_end_s2,
    bd_mtx_group_type_s2,
    bd_mtx_group_off_s2,
    bd_mtx_group_total_s2,
    bd_mtx_place_word_s3
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEGS = BD_MTX_SEGS;
  localparam integer COUNT = BD_MTX_LIST_MAX / 3;

  input wire clk;

  // segment descriptors and list offsets
  input wire [BD_MTX_DATA_W-1:0] bd_mtx_group_data_s2;
  input wire [SEGS-1:0] bd_mtx_group_first_s2;
  input wire [SEGS*BD_MTX_START_W-1:0] bd_mtx_group_start_s2;
  input wire [SEGS-1:0] bd_mtx_group_mark_s2;
  input wire [SEGS*BD_MTX_CNT_W-1:0] bd_mtx_group_nd_s2;
  input wire [SEGS-1:0] bd_mtx_group_end_s2;
  input wire [SEGS*BD_MTX_TYPE_W-1:0] bd_mtx_group_type_s2;
  input wire [SEGS*BD_MTX_OFF_W-1:0] bd_mtx_group_off_s2;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_group_total_s2;

  // list words of this group
  output wire [BD_MTX_IW*COUNT-1:0] bd_mtx_place_word_s3;

  bd_mtx_place #(
      .FIRST(COUNT),
      .COUNT(COUNT)
  ) u_place (
      .clk                  (clk),
      .bd_mtx_group_data_s2 (bd_mtx_group_data_s2),
      .bd_mtx_group_first_s2(bd_mtx_group_first_s2),
      .bd_mtx_group_start_s2(bd_mtx_group_start_s2),
      .bd_mtx_group_mark_s2 (bd_mtx_group_mark_s2),
      .bd_mtx_group_nd_s2   (bd_mtx_group_nd_s2),
      .bd_mtx_group_end_s2  (bd_mtx_group_end_s2),
      .bd_mtx_group_type_s2 (bd_mtx_group_type_s2),
      .bd_mtx_group_off_s2  (bd_mtx_group_off_s2),
      .bd_mtx_group_total_s2(bd_mtx_group_total_s2),
      .bd_mtx_place_word_s3 (bd_mtx_place_word_s3)
  );

endmodule
