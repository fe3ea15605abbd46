// fcor marker verdict

module bd_fcor_mk (
    clk,
    rst_n,
    bd_fcor_bt_mk_fire,
    bd_fcor_bt_mk_bad,
    bd_fcor_bt_beat,
    bd_fcor_mk_valid,
    bd_fcor_mk_good
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bd_fcor_bt_mk_fire;
  input wire bd_fcor_bt_mk_bad;
  input wire [BD_BEAT_W-1:0] bd_fcor_bt_beat;
  output reg bd_fcor_mk_valid;
  output reg [BD_LANES-1:0] bd_fcor_mk_good;

  localparam integer FIXED_W = 64;
  localparam integer LANE_LSB = 64;
  localparam integer LANE_INV_LSB = 68;
  localparam integer COUNT_W = 7;
  localparam integer CHECK_W = 72;
  localparam [COUNT_W-1:0] TOL = BD_MK_TOL[COUNT_W-1:0];

  reg [7:0] good_c;

  // Check each lane's fixed field and lane number
  always @(*) begin : l_check
    integer l;
    integer t;
    integer n;
    integer i;
    reg [CHECK_W-1:0] mk;
    reg [FIXED_W-1:0] diff;
    reg [FIXED_W*COUNT_W-1:0] sums;
    for (l = 0; l < BD_LANES; l = l + 1) begin
      for (t = 0; t < CHECK_W; t = t + 1) begin
        mk[t] = bd_fcor_bt_beat[BD_SYM_W*(BD_LANES*(t/BD_SYM_W)+l)+t%BD_SYM_W];
      end
      diff = mk[FIXED_W-1:0] ^ BD_MK_FIXED;
      sums = {FIXED_W * COUNT_W{1'b0}};
      for (i = 0; i < FIXED_W; i = i + 1) sums[COUNT_W*i] = diff[i];
      for (n = FIXED_W; n > 1; n = n / 2) begin
        for (i = 0; i < n / 2; i = i + 1) begin
          sums[COUNT_W*i+:COUNT_W] = sums[COUNT_W*2*i+:COUNT_W] + sums[COUNT_W*(2*i+1)+:COUNT_W];
        end
      end
      good_c[l] = sums[COUNT_W-1:0] <= TOL && mk[LANE_LSB+:4] == l[3:0] &&
          mk[LANE_INV_LSB+:4] == ~l[3:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fcor_mk_valid <= 1'b0;
      bd_fcor_mk_good  <= 8'd0;
    end else begin
      bd_fcor_mk_valid <= bd_fcor_bt_mk_fire;
      bd_fcor_mk_good  <= (bd_fcor_bt_mk_fire && !bd_fcor_bt_mk_bad) ? good_c : 8'd0;
    end
  end

endmodule
