// MAC receive time stamps

module bd_mrx_ts (
    clk,
    rst_n,
    bd_mrx_delin_sof_s1,
    bd_mrx_delin_sof_time_s1,
    bd_mrx_delin_sof_age_s1,
    bd_mrx_delin_sof_byp_s1,
    bd_mrx_fifo_ts_keep_s1,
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

  // stamps whose start the segment buffer kept
  input wire [BD_MRX_STAMPS-1:0] bd_mrx_fifo_ts_keep_s1;

  // stamps in frame order
  input wire [BD_MRX_STAMPS-1:0] bd_mrx_ts_pop;
  output wire [BD_MRX_STAMPS * BD_TIME_W-1:0] bd_mrx_ts_head;

  localparam integer LAT_W = BD_MRX_LAT_W;
  localparam integer DELAY_W = BD_MRX_DELAY_W;
  localparam integer AGE_W = BD_MRX_AGE_W;
  localparam integer AGE_PROD_W = BD_MRX_AGE_PROD_W;
  localparam integer HALF_W = BD_MRX_TS_HALF_W;
  localparam integer STAMPS = BD_MRX_STAMPS;

  // Lane pins to the beat at this unit, less the block age
  localparam integer PATH_LAT = BD_LANE_RX_LAT + BD_FCOR_AGE_BASE + BD_PCS_RX_LAT + BD_CDC_LAT;
  localparam integer PATH_LAT_BYP = BD_LANE_RX_LAT + BD_FCOR_AGE_BASE_BYP + BD_PCS_RX_LAT +
      BD_CDC_LAT;

  // Register the increment ahead of the multiplies, which do not fit behind the input delay. It
  // changes only by a register write, so the extra cycle shows only in stamps near a write.
  reg [BD_MRX_INCR_W-1:0] incr;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) incr <= {BD_MRX_INCR_W{1'b0}};
    else incr <= time_incr;
  end

  // Form every age product with one adder from shifted copies of the increment, because a
  // general multiply by the age index does not fit in one cycle
  wire [AGE_PROD_W-1:0] incr_1 = {{AGE_W{1'b0}}, incr};
  wire [AGE_PROD_W-1:0] incr_3 = incr_1 + (incr_1 << 1);

  // Delay products, static while traffic runs
  reg [DELAY_W-1:0] base_prod;
  reg [DELAY_W-1:0] base_byp_prod;
  reg [AGE_PROD_W-1:0] age_prod[0:BD_MRX_AGES-1];
  integer a;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_prod <= {DELAY_W{1'b0}};
      base_byp_prod <= {DELAY_W{1'b0}};
      for (a = 0; a < BD_MRX_AGES; a = a + 1) age_prod[a] <= {AGE_PROD_W{1'b0}};
    end else begin
      base_prod <= {{LAT_W{1'b0}}, incr} * PATH_LAT[LAT_W-1:0];
      base_byp_prod <= {{LAT_W{1'b0}}, incr} * PATH_LAT_BYP[LAT_W-1:0];
      age_prod[0] <= {AGE_PROD_W{1'b0}};
      age_prod[1] <= incr_1;
      age_prod[2] <= incr_1 << 1;
      age_prod[3] <= incr_3;
      age_prod[4] <= incr_1 << 2;
      age_prod[5] <= incr_1 + (incr_1 << 2);
      age_prod[6] <= incr_3 << 1;
      age_prod[7] <= (incr_1 << 3) - incr_1;
    end
  end

  // Sum the delay, then subtract it in two halves
  reg [STAMPS-1:0] sof_s2;
  reg [STAMPS*BD_TIME_W-1:0] time_s2;
  reg [STAMPS*DELAY_W-1:0] sub_s2;
  reg [STAMPS-1:0] sof_s3;
  reg [STAMPS*HALF_W-1:0] high_s3;
  reg [STAMPS*(HALF_W+1)-1:0] low_s3;
  reg [STAMPS*BD_TIME_W-1:0] stamp_s3;
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_s2  <= {STAMPS{1'b0}};
      time_s2 <= {(STAMPS * BD_TIME_W) {1'b0}};
      sub_s2  <= {(STAMPS * DELAY_W) {1'b0}};
      sof_s3  <= {STAMPS{1'b0}};
      high_s3 <= {(STAMPS * HALF_W) {1'b0}};
      low_s3  <= {(STAMPS * (HALF_W + 1)) {1'b0}};
    end else begin
      // Drop the stamps of starts that the buffer refused
      sof_s2  <= bd_mrx_delin_sof_s1 & bd_mrx_fifo_ts_keep_s1;
      time_s2 <= bd_mrx_delin_sof_time_s1;
      for (e = 0; e < STAMPS; e = e + 1) begin
        sub_s2[DELAY_W*e+:DELAY_W] <= (bd_mrx_delin_sof_byp_s1[e] ? base_byp_prod : base_prod) +
            {{(DELAY_W - AGE_PROD_W) {1'b0}}, age_prod[bd_mrx_delin_sof_age_s1[AGE_W*e+:AGE_W]]};
        low_s3[(HALF_W+1)*e+:HALF_W+1] <= {1'b0, time_s2[BD_TIME_W*e+:HALF_W]} -
            {{(HALF_W + 1 - DELAY_W) {1'b0}}, sub_s2[DELAY_W*e+:DELAY_W]};
        high_s3[HALF_W*e+:HALF_W] <= time_s2[BD_TIME_W*e+HALF_W+:HALF_W];
      end
      sof_s3 <= sof_s2;
    end
  end

  // Finish the upper half as the stamp is queued
  always @(*) begin
    for (e = 0; e < STAMPS; e = e + 1)
    stamp_s3[BD_TIME_W*e+:BD_TIME_W] = {
      high_s3[HALF_W*e+:HALF_W] - {{(HALF_W - 1) {1'b0}}, low_s3[(HALF_W+1)*e+HALF_W]},
      low_s3[(HALF_W+1)*e+:HALF_W]
    };
  end

  // Queue of stamps waiting for their start segment
  reg [BD_TIME_W-1:0] mem[0:BD_MRX_TS_DEPTH-1];
  reg [BD_MRX_TS_AW-1:0] wr_ptr;
  reg [BD_MRX_TS_AW-1:0] rd_ptr;
  reg [BD_MRX_TS_AW:0] fill;
  wire [STAMPS-1:0] push = {1'b0, sof_s3[0]} + {1'b0, sof_s3[1]};

  assign bd_mrx_ts_head = {mem[rd_ptr+1'b1], mem[rd_ptr]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {BD_MRX_TS_AW{1'b0}};
      rd_ptr <= {BD_MRX_TS_AW{1'b0}};
      fill   <= {(BD_MRX_TS_AW + 1) {1'b0}};
    end else begin
      wr_ptr <= wr_ptr + {{(BD_MRX_TS_AW - STAMPS) {1'b0}}, push};
      rd_ptr <= rd_ptr + {{(BD_MRX_TS_AW - STAMPS) {1'b0}}, bd_mrx_ts_pop};
      fill   <= fill + {{(BD_MRX_TS_AW + 1 - STAMPS) {1'b0}}, push}
                - {{(BD_MRX_TS_AW + 1 - STAMPS) {1'b0}}, bd_mrx_ts_pop};
    end
  end

  // Stamp storage needs no reset
  always @(posedge clk) begin
    if (sof_s3[0]) mem[wr_ptr] <= stamp_s3[0+:BD_TIME_W];
    if (sof_s3[1])
      mem[wr_ptr+{{(BD_MRX_TS_AW-1) {1'b0}}, sof_s3[0]}] <= stamp_s3[BD_TIME_W+:BD_TIME_W];
  end

endmodule
