// MAC transmit word merge and FCS

module bd_mtx_merge (
    input  wire          clk,
    input  wire          rst_n,
    // groups
    input  wire          bd_mtx_group_valid_s2,
    input  wire [6719:0] bd_mtx_group_word_s2,
    input  wire [  31:0] bd_mtx_group_cnt_s2,
    input  wire [  47:0] bd_mtx_group_off_s2,
    input  wire [   5:0] bd_mtx_group_total_s2,
    input  wire [   1:0] bd_mtx_group_fix_valid_s2,
    input  wire [   5:0] bd_mtx_group_fix_seg_s2,
    input  wire [   9:0] bd_mtx_group_fix_sel_s2,
    input  wire [  11:0] bd_mtx_group_fix_word_s2,
    input  wire [   5:0] bd_mtx_group_fix_byte_s2,
    // CRC state at each segment end
    input  wire [ 255:0] bd_mtx_crc_state,
    // merged word list
    output reg           bd_mtx_merge_valid_s3,
    output reg  [2519:0] bd_mtx_merge_word_s3,
    output reg  [   5:0] bd_mtx_merge_count_s3,
    output reg  [   1:0] bd_mtx_merge_fix_valid_s3,
    output reg  [  11:0] bd_mtx_merge_fix_word_s3,
    output reg  [   5:0] bd_mtx_merge_fix_byte_s3,
    output reg  [  63:0] bd_mtx_merge_fcs_s3
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer GW = BD_MTX_IW * BD_MTX_GROUP_MAX;
  localparam integer FIXES = 19;

  // Finish the CRC of both frame ends
  wire [31:0] end_state[0:1];
  wire [32*FIXES-1:0] fixed[0:1];
  reg [31:0] fcs_c[0:1];

  assign end_state[0] = bd_mtx_crc_state[32*bd_mtx_group_fix_seg_s2[2:0]+:32];
  assign end_state[1] = bd_mtx_crc_state[32*bd_mtx_group_fix_seg_s2[5:3]+:32];

  genvar f;
  genvar z;
  generate
    for (f = 0; f < 2; f = f + 1) begin : g_end
      // Remove the zero fill past the last byte
      for (z = 0; z < 16; z = z + 1) begin : g_back
        bd_crc32_shift #(
            .BYTES  (z),
            .INVERSE(1)
        ) u_back (
            .crc_in (end_state[f]),
            .crc_out(fixed[f][32*z+:32])
        );
      end
      // Add the pad of a short frame
      for (z = 0; z < 3; z = z + 1) begin : g_pad
        bd_crc32_shift #(
            .BYTES  (44 - 16 * z),
            .INVERSE(0)
        ) u_pad (
            .crc_in (end_state[f]),
            .crc_out(fixed[f][32*(16+z)+:32])
        );
      end
    end
  endgenerate

  integer e;
  always @(*) begin
    for (e = 0; e < 2; e = e + 1) begin
      fcs_c[e] = ~fixed[e][32*bd_mtx_group_fix_sel_s2[5*e+:5]+:32];
    end
  end

  // Concatenate the groups
  reg     [BD_MTX_IW*BD_MTX_LIST_MAX-1:0] list_c;
  reg     [                          5:0] dest;
  integer                                 s;
  integer                                 j;
  always @(*) begin
    list_c = {(BD_MTX_IW * BD_MTX_LIST_MAX) {1'b0}};
    dest   = 6'd0;
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      for (j = 0; j < BD_MTX_GROUP_MAX; j = j + 1) begin
        dest = bd_mtx_group_off_s2[6*s+:6] + j[5:0];
        if ((j < bd_mtx_group_cnt_s2[4*s+:4]) && ({26'd0, dest} < BD_MTX_LIST_MAX))
          list_c[BD_MTX_IW*dest+:BD_MTX_IW] = list_c[BD_MTX_IW*dest+:BD_MTX_IW] |
              bd_mtx_group_word_s2[GW*s+BD_MTX_IW*j+:BD_MTX_IW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_mtx_merge_valid_s3     <= 1'b0;
      bd_mtx_merge_count_s3     <= 6'd0;
      bd_mtx_merge_fix_valid_s3 <= 2'd0;
      bd_mtx_merge_fix_word_s3  <= 12'd0;
      bd_mtx_merge_fix_byte_s3  <= 6'd0;
    end else begin
      bd_mtx_merge_valid_s3     <= bd_mtx_group_valid_s2;
      bd_mtx_merge_count_s3     <= bd_mtx_group_valid_s2 ? bd_mtx_group_total_s2 : 6'd0;
      bd_mtx_merge_fix_valid_s3 <= bd_mtx_group_valid_s2 ? bd_mtx_group_fix_valid_s2 : 2'd0;
      bd_mtx_merge_fix_word_s3  <= bd_mtx_group_fix_word_s2;
      bd_mtx_merge_fix_byte_s3  <= bd_mtx_group_fix_byte_s2;
    end
  end

  // List words and FCS need no reset
  always @(posedge clk) begin
    bd_mtx_merge_word_s3 <= list_c;
    bd_mtx_merge_fcs_s3  <= {fcs_c[1], fcs_c[0]};
  end

endmodule
