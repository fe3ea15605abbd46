// MAC receive time stamps

module bd_mrx_ts (
    clk,
    rst_n,
    bd_mrx_delin_sof_s1,
    bd_mrx_delin_sof_time_s1,
    bd_mrx_delin_sof_age_s1,
    bd_mrx_delin_sof_byp_s1,
    time_incr,
    bd_mrx_ts_pop,
    bd_mrx_ts_head
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  `include "bd_lane.vh"
  `include "bd_fcor.vh"
  `include "bd_pcs.vh"
  `include "bd_cdc.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // frame starts with their start word time and block age
  input wire [BD_MRX_STAMPS-1:0] bd_mrx_delin_sof_s1;
  input wire [BD_MRX_STAMPS * BD_TIME_W-1:0] bd_mrx_delin_sof_time_s1;
  input wire [BD_MRX_STAMPS * BD_MRX_AGE_W-1:0] bd_mrx_delin_sof_age_s1;
  input wire [BD_MRX_STAMPS-1:0] bd_mrx_delin_sof_byp_s1;
  input wire [BD_MRX_INCR_W-1:0] time_incr;

  // stamps in frame order
  input wire [BD_MRX_STAMPS-1:0] bd_mrx_ts_pop;
  output wire [BD_MRX_STAMPS * BD_TIME_W-1:0] bd_mrx_ts_head;

  // Lane pins to the beat at this unit, less the block age
  localparam integer PATH_LAT = BD_LANE_RX_LAT + BD_FCOR_AGE_BASE + BD_PCS_RX_LAT + BD_CDC_LAT;
  localparam integer PATH_LAT_BYP = BD_LANE_RX_LAT + BD_FCOR_AGE_BASE_BYP + BD_PCS_RX_LAT +
      BD_CDC_LAT;

  // Delay products, static while traffic runs
  reg [37:0] base_prod;
  reg [37:0] base_byp_prod;
  reg [34:0] age_prod[0:7];
  integer a;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_prod <= 38'd0;
      base_byp_prod <= 38'd0;
      for (a = 0; a < 8; a = a + 1) age_prod[a] <= 35'd0;
    end else begin
      base_prod <= {6'd0, time_incr} * PATH_LAT[5:0];
      base_byp_prod <= {6'd0, time_incr} * PATH_LAT_BYP[5:0];
      for (a = 0; a < 8; a = a + 1) age_prod[a] <= {3'd0, time_incr} * a[2:0];
    end
  end

  // Sum the delay, then subtract it in two halves
  reg [1:0] sof_s2;
  reg [159:0] time_s2;
  reg [75:0] sub_s2;
  reg [1:0] sof_s3;
  reg [79:0] high_s3;
  reg [81:0] low_s3;
  reg [159:0] stamp_s3;
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_s2  <= 2'd0;
      time_s2 <= 160'd0;
      sub_s2  <= 76'd0;
      sof_s3  <= 2'd0;
      high_s3 <= 80'd0;
      low_s3  <= 82'd0;
    end else begin
      sof_s2  <= bd_mrx_delin_sof_s1;
      time_s2 <= bd_mrx_delin_sof_time_s1;
      for (e = 0; e < 2; e = e + 1) begin
        sub_s2[38*e+:38] <= (bd_mrx_delin_sof_byp_s1[e] ? base_byp_prod : base_prod) +
            {3'd0, age_prod[bd_mrx_delin_sof_age_s1[3*e+:3]]};
        low_s3[41*e+:41] <= {1'b0, time_s2[80*e+:40]} - {3'd0, sub_s2[38*e+:38]};
        high_s3[40*e+:40] <= time_s2[80*e+40+:40];
      end
      sof_s3 <= sof_s2;
    end
  end

  // Finish the upper half as the stamp is queued
  always @(*) begin
    for (e = 0; e < 2; e = e + 1)
    stamp_s3[80*e+:80] = {high_s3[40*e+:40] - {39'd0, low_s3[41*e+40]}, low_s3[41*e+:40]};
  end

  // Queue of stamps waiting for their start segment
  reg [79:0] mem[0:BD_MRX_TS_DEPTH-1];
  reg [BD_MRX_TS_AW-1:0] wr_ptr;
  reg [BD_MRX_TS_AW-1:0] rd_ptr;
  reg [BD_MRX_TS_AW:0] fill;
  wire [1:0] push = {1'b0, sof_s3[0]} + {1'b0, sof_s3[1]};

  assign bd_mrx_ts_head = {mem[rd_ptr+1'b1], mem[rd_ptr]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {BD_MRX_TS_AW{1'b0}};
      rd_ptr <= {BD_MRX_TS_AW{1'b0}};
      fill   <= {(BD_MRX_TS_AW + 1) {1'b0}};
    end else begin
      wr_ptr <= wr_ptr + {{(BD_MRX_TS_AW - 2) {1'b0}}, push};
      rd_ptr <= rd_ptr + {{(BD_MRX_TS_AW - 2) {1'b0}}, bd_mrx_ts_pop};
      fill   <= fill + {{(BD_MRX_TS_AW - 1) {1'b0}}, push}
                - {{(BD_MRX_TS_AW - 1) {1'b0}}, bd_mrx_ts_pop};
    end
  end

  // Stamp storage needs no reset
  always @(posedge clk) begin
    if (sof_s3[0]) mem[wr_ptr] <= stamp_s3[79:0];
    if (sof_s3[1]) mem[wr_ptr+{{(BD_MRX_TS_AW-1) {1'b0}}, sof_s3[0]}] <= stamp_s3[159:80];
  end

endmodule
