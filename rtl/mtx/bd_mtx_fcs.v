// MAC transmit FCS finish

module bd_mtx_fcs (
    clk,
    rst_n,
    bd_mtx_group_fix_seg_s2,
    bd_mtx_group_fix_sel_s2,
    bd_mtx_group_fix_byte_s2,
    bd_mtx_crc_state,
    bd_mtx_fcs_wide_s3
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEGS = BD_MTX_SEGS;
  localparam integer FIXED = 19;
  localparam integer PATCH_W = 2 * BD_WORD_W;

  input wire clk;
  input wire rst_n;

  // frame ends of the grouped beat
  input wire [BD_MTX_FIXES*BD_MTX_SEG_IDX_W-1:0] bd_mtx_group_fix_seg_s2;
  input wire [BD_MTX_FIXES*BD_MTX_FIX_SEL_W-1:0] bd_mtx_group_fix_sel_s2;
  input wire [BD_MTX_FIXES*BD_MTX_FIX_BYTE_W-1:0] bd_mtx_group_fix_byte_s2;

  // CRC state at each segment end
  input wire [SEGS*BD_MTX_FCS_W-1:0] bd_mtx_crc_state;

  // FCS of each end at its byte in the fix-up word and the word after it
  output reg [BD_MTX_FIXES*PATCH_W-1:0] bd_mtx_fcs_wide_s3;

  reg [BD_MTX_FIXES*BD_MTX_FIX_BYTE_W-1:0] fix_byte_s3;
  reg [BD_MTX_FIXES*BD_MTX_FCS_W-1:0] fcs_s3;

  // Finish the CRC of both frame ends
  wire [BD_MTX_FCS_W-1:0] end_state[0:BD_MTX_FIXES-1];
  wire [BD_MTX_FCS_W*FIXED-1:0] fixed[0:BD_MTX_FIXES-1];
  reg [BD_MTX_FCS_W-1:0] fcs_c[0:BD_MTX_FIXES-1];

  genvar f;
  genvar z;
  generate
    for (f = 0; f < BD_MTX_FIXES; f = f + 1) begin : g_end
      assign end_state[f] = bd_mtx_crc_state[BD_MTX_FCS_W*
          bd_mtx_group_fix_seg_s2[BD_MTX_SEG_IDX_W*f+:BD_MTX_SEG_IDX_W]+:BD_MTX_FCS_W];

      // Remove the zero fill past the last byte
      for (z = 0; z < BD_MTX_SEG_BYTES; z = z + 1) begin : g_back
        bd_crc32_shift #(
            .BYTES  (z),
            .INVERSE(1)
        ) u_back (
            .crc_in (end_state[f]),
            .crc_out(fixed[f][BD_MTX_FCS_W*z+:BD_MTX_FCS_W])
        );
      end

      // Add the pad of a short frame
      for (z = 0; z < 3; z = z + 1) begin : g_pad
        bd_crc32_shift #(
            .BYTES  (44 - 16 * z),
            .INVERSE(0)
        ) u_pad (
            .crc_in (end_state[f]),
            .crc_out(fixed[f][BD_MTX_FCS_W*(BD_MTX_SEG_BYTES+z)+:BD_MTX_FCS_W])
        );
      end
    end
  endgenerate

  integer e;
  always @(*) begin
    for (e = 0; e < BD_MTX_FIXES; e = e + 1) begin
      fcs_c[e] = ~fixed[e][BD_MTX_FCS_W*bd_mtx_group_fix_sel_s2[BD_MTX_FIX_SEL_W*e+:BD_MTX_FIX_SEL_W]+:BD_MTX_FCS_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fix_byte_s3 <= {(BD_MTX_FIXES * BD_MTX_FIX_BYTE_W) {1'b0}};
    else fix_byte_s3 <= bd_mtx_group_fix_byte_s2;
  end

  // FCS needs no reset
  always @(posedge clk) begin
    fcs_s3 <= {fcs_c[1], fcs_c[0]};
  end

  // Move each FCS to its byte, across two words
  integer w;
  always @(*) begin
    for (w = 0; w < BD_MTX_FIXES; w = w + 1) begin
      bd_mtx_fcs_wide_s3[PATCH_W*w+:PATCH_W] =
          {{(PATCH_W - BD_MTX_FCS_W) {1'b0}}, fcs_s3[BD_MTX_FCS_W*w+:BD_MTX_FCS_W]} <<
          (8 * fix_byte_s3[BD_MTX_FIX_BYTE_W*w+:BD_MTX_FIX_BYTE_W]);
    end
  end

endmodule
