// MAC transmit segment CRC

module bd_mtx_crc (
    clk,
    rst_n,
    bd_mtx_in_valid_s1,
    bd_mtx_in_sop_s1,
    bd_mtx_in_crc_data_s1,
    bd_mtx_crc_state
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // beat with the first four bytes of each frame inverted
  input wire bd_mtx_in_valid_s1;
  input wire [BD_MTX_SEGS-1:0] bd_mtx_in_sop_s1;
  input wire [BD_MTX_DATA_W-1:0] bd_mtx_in_crc_data_s1;

  // CRC state at segment ends, alongside the grouped beat
  output wire [BD_MTX_SEGS*BD_MTX_FCS_W-1:0] bd_mtx_crc_state;

  // Hand the states on unregistered, because the merge stage finishes the CRC
  // in the same cycle
  bd_crc32_beat #(
      .SEGS     (BD_MTX_SEGS),
      .SEG_BYTES(BD_MTX_SEG_BYTES),
      .OUT_REG  (0)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bd_mtx_in_valid_s1),
      .in_data  (bd_mtx_in_crc_data_s1),
      .in_sop   (bd_mtx_in_sop_s1),
      .out_state(bd_mtx_crc_state)
  );

endmodule
