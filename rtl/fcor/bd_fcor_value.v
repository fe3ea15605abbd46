// fcor Forney values of a group of slots

module bd_fcor_value #(
    parameter integer SYMS  = 100,
    parameter integer FIRST = 0
) (
    clk,
    bd_fcor_fy_valid_s2,
    bd_fcor_fy_rank_s2,
    bd_fcor_fy_fits_s2,
    bd_fcor_fy_lo_s2,
    bd_fcor_fy_wv_s2,
    bd_fcor_fy_part
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_gf_inv.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS = bd_fcor_positions(SYMS);
  localparam integer CHUNK_W = POS * BD_SYM_W;
  localparam integer COUNT = BD_FCOR_GROUP_SLOTS;
  localparam integer SLOT_W = COUNT * BD_SYM_W;

  input wire clk;
  input wire bd_fcor_fy_valid_s2;
  input wire [POS*BD_FCOR_RANK_W-1:0] bd_fcor_fy_rank_s2;
  input wire [POS-1:0] bd_fcor_fy_fits_s2;
  input wire [CHUNK_W-1:0] bd_fcor_fy_lo_s2;
  input wire [CHUNK_W-1:0] bd_fcor_fy_wv_s2;
  output reg [CHUNK_W-1:0] bd_fcor_fy_part;

  reg  [COUNT*POS-1:0] pick_c;
  reg  [   SLOT_W-1:0] slot_wv_c;
  reg  [   SLOT_W-1:0] slot_lo_c;
  reg  [COUNT*POS-1:0] pick_s3;
  reg  [   SLOT_W-1:0] slot_wv_s3;
  reg  [   SLOT_W-1:0] slot_lo_s3;
  wire [   SLOT_W-1:0] value;

  // Gather the roots of each slot with one-hot selects and reduction trees
  genvar j;
  generate
    for (j = 0; j < COUNT; j = j + 1) begin : g_slot
      localparam integer SLOT_I = FIRST + j;
      localparam [BD_FCOR_RANK_W-1:0] SLOT = SLOT_I[BD_FCOR_RANK_W-1:0];

      always @(*) begin : l_select
        integer q;
        integer i;
        reg [POS-1:0] wv_bits;
        reg [POS-1:0] lo_bits;
        for (q = 0; q < POS; q = q + 1) begin
          pick_c[POS*j+q] = bd_fcor_fy_fits_s2[q] && bd_fcor_fy_rank_s2[BD_FCOR_RANK_W*q+:BD_FCOR_RANK_W] == SLOT;
        end
        for (i = 0; i < BD_SYM_W; i = i + 1) begin
          for (q = 0; q < POS; q = q + 1) begin
            wv_bits[q] = bd_fcor_fy_wv_s2[BD_SYM_W*q+i];
            lo_bits[q] = bd_fcor_fy_lo_s2[BD_SYM_W*q+i];
          end
          slot_wv_c[BD_SYM_W*j+i] = |(pick_c[POS*j+:POS] & wv_bits);
          slot_lo_c[BD_SYM_W*j+i] = |(pick_c[POS*j+:POS] & lo_bits);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (bd_fcor_fy_valid_s2) begin
      pick_s3    <= pick_c;
      slot_wv_s3 <= slot_wv_c;
      slot_lo_s3 <= slot_lo_c;
    end
  end

  // Divide by the derivative
  generate
    for (j = 0; j < COUNT; j = j + 1) begin : g_value
      assign value[BD_SYM_W*j+:BD_SYM_W] = bd_gf_mul(
          slot_wv_s3[BD_SYM_W*j+:BD_SYM_W], bd_gf_inv(slot_lo_s3[BD_SYM_W*j+:BD_SYM_W])
      );
    end
  endgenerate

  // Spread the values back to their positions
  genvar p;
  generate
    for (p = 0; p < POS; p = p + 1) begin : g_spread
      always @(*) begin : l_spread
        integer k;
        integer i;
        reg [COUNT-1:0] pick;
        reg [COUNT-1:0] bits;
        for (k = 0; k < COUNT; k = k + 1) pick[k] = pick_s3[POS*k+p];
        for (i = 0; i < BD_SYM_W; i = i + 1) begin
          for (k = 0; k < COUNT; k = k + 1) bits[k] = value[BD_SYM_W*k+i];
          bd_fcor_fy_part[BD_SYM_W*p+i] = |(pick & bits);
        end
      end
    end
  endgenerate

endmodule
