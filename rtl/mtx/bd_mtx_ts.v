// MAC transmit time stamps

module bd_mtx_ts (
    clk,
    rst_n,
    bd_mtx_group_tag_push,
    bd_mtx_group_tag,
    bd_fenc_ts_fire,
    time_now,
    time_incr,
    txts_valid,
    txts_tag,
    txts_time,
    txts_replay,
    bd_mtx_ev_ts_lost
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  `include "bd_lane.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // tags in start order
  input wire [BD_MTX_FIXES-1:0] bd_mtx_group_tag_push;
  input wire [BD_MTX_FIXES*BD_MTX_TAG_ENTRY_W-1:0] bd_mtx_group_tag;

  // fires from the encoder
  input wire [BD_MTX_FIRE_W-1:0] bd_fenc_ts_fire;
  input wire [BD_MTX_TIME_W-1:0] time_now;
  input wire [BD_MTX_INCR_W-1:0] time_incr;

  // report
  output reg txts_valid;
  output reg [BD_MTX_TAG_W-1:0] txts_tag;
  output reg [BD_MTX_TIME_W-1:0] txts_time;
  output reg [BD_REPLAY_W-1:0] txts_replay;
  output reg bd_mtx_ev_ts_lost;

  localparam integer ENTRY_W = BD_MTX_TAG_ENTRY_W;
  localparam integer TAGS_W = BD_MTX_FIXES * ENTRY_W;
  localparam integer HALF_W = BD_MTX_TIME_W / 2;
  localparam integer OFFSET_W = BD_MTX_INCR_W + 2;
  localparam integer REPORT_W = BD_MTX_TIME_W + ENTRY_W;
  localparam integer LAT_W = OFFSET_W - BD_MTX_INCR_W;
  localparam [LAT_W-1:0] LANE_LAT = BD_LANE_TX_LAT[LAT_W-1:0];
  localparam [BD_MTX_FIRE_W-1:0] FIRE_NONE = 0;
  localparam [BD_MTX_FIRE_W-1:0] FIRE_MAX = BD_MTX_FIXES[BD_MTX_FIRE_W-1:0];
  localparam integer ROOM = BD_MTX_TXTS_DEPTH - BD_MTX_FIXES;
  localparam [BD_MTX_TXTS_AW:0] REPORT_ROOM = ROOM[BD_MTX_TXTS_AW:0];

  // Tag queue
  reg [ENTRY_W-1:0] tag_mem[0:BD_MTX_TAG_DEPTH-1];
  reg [BD_MTX_TAG_AW-1:0] tag_wr;
  reg [BD_MTX_TAG_AW-1:0] tag_rd;
  reg [BD_MTX_TAG_AW:0] tag_fill;

  wire [BD_MTX_FIRE_W-1:0] tag_in = bd_mtx_group_tag_push[0] + bd_mtx_group_tag_push[1];
  wire [BD_MTX_FIRE_W-1:0] fire_ok = (tag_fill >= {{(BD_MTX_TAG_AW + 1 - BD_MTX_FIRE_W) {1'b0}}, bd_fenc_ts_fire}) ? bd_fenc_ts_fire
                                                                     : tag_fill[BD_MTX_FIRE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr   <= {BD_MTX_TAG_AW{1'b0}};
      tag_rd   <= {BD_MTX_TAG_AW{1'b0}};
      tag_fill <= {(BD_MTX_TAG_AW + 1) {1'b0}};
    end else begin
      tag_wr <= tag_wr + {{(BD_MTX_TAG_AW - 2) {1'b0}}, tag_in};
      tag_rd <= tag_rd + {{(BD_MTX_TAG_AW - 2) {1'b0}}, fire_ok};
      tag_fill <= tag_fill + {{(BD_MTX_TAG_AW - 1) {1'b0}}, tag_in}
                  - {{(BD_MTX_TAG_AW - 1) {1'b0}}, fire_ok};
    end
  end

  // Tag storage needs no reset
  always @(posedge clk) begin
    if (bd_mtx_group_tag_push[0]) tag_mem[tag_wr] <= bd_mtx_group_tag[0+:ENTRY_W];
    if (bd_mtx_group_tag_push[1]) tag_mem[tag_wr+1'b1] <= bd_mtx_group_tag[ENTRY_W+:ENTRY_W];
  end

  // Offset to the lane pins
  reg [OFFSET_W-1:0] offset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) offset <= {OFFSET_W{1'b0}};
    else offset <= LANE_LAT * {{LAT_W{1'b0}}, time_incr};
  end

  // Capture the fire time, then add in two halves
  reg [BD_MTX_FIRE_W-1:0] fire_s1;
  reg [TAGS_W-1:0] tags_s1;
  reg [BD_MTX_TIME_W-1:0] time_s1;
  reg [BD_MTX_FIRE_W-1:0] fire_s2;
  reg [TAGS_W-1:0] tags_s2;
  reg [HALF_W:0] low_s2;
  reg [HALF_W-1:0] high_s2;
  reg [BD_MTX_FIRE_W-1:0] fire_s3;
  reg [TAGS_W-1:0] tags_s3;
  reg [BD_MTX_TIME_W-1:0] time_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_s1 <= {BD_MTX_FIRE_W{1'b0}};
      tags_s1 <= {TAGS_W{1'b0}};
      time_s1 <= {BD_MTX_TIME_W{1'b0}};
      fire_s2 <= {BD_MTX_FIRE_W{1'b0}};
      tags_s2 <= {TAGS_W{1'b0}};
      low_s2  <= {(HALF_W + 1) {1'b0}};
      high_s2 <= {HALF_W{1'b0}};
      fire_s3 <= {BD_MTX_FIRE_W{1'b0}};
      tags_s3 <= {TAGS_W{1'b0}};
      time_s3 <= {BD_MTX_TIME_W{1'b0}};
    end else begin
      fire_s1 <= fire_ok;
      tags_s1 <= {tag_mem[tag_rd+1'b1], tag_mem[tag_rd]};
      time_s1 <= time_now;
      fire_s2 <= fire_s1;
      tags_s2 <= tags_s1;
      low_s2  <= {1'b0, time_s1[HALF_W-1:0]} + {{(HALF_W + 1 - OFFSET_W) {1'b0}}, offset};
      high_s2 <= time_s1[BD_MTX_TIME_W-1:HALF_W];
      fire_s3 <= fire_s2;
      tags_s3 <= tags_s2;
      time_s3 <= {high_s2 + {{(HALF_W - 1) {1'b0}}, low_s2[HALF_W]}, low_s2[HALF_W-1:0]};
    end
  end

  // Report queue, one stamp a cycle
  reg [REPORT_W-1:0] rep_mem[0:BD_MTX_TXTS_DEPTH-1];
  reg [BD_MTX_TXTS_AW-1:0] rep_wr;
  reg [BD_MTX_TXTS_AW-1:0] rep_rd;
  reg [BD_MTX_TXTS_AW:0] rep_fill;
  wire [BD_MTX_FIRE_W-1:0] rep_in = (fire_s3 > FIRE_MAX) ? FIRE_MAX : fire_s3;
  wire room = (rep_fill <= REPORT_ROOM);
  wire [BD_MTX_FIRE_W-1:0] rep_push = room ? rep_in : FIRE_NONE;
  wire rep_pop = (rep_fill != {(BD_MTX_TXTS_AW + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_wr            <= {BD_MTX_TXTS_AW{1'b0}};
      rep_rd            <= {BD_MTX_TXTS_AW{1'b0}};
      rep_fill          <= {(BD_MTX_TXTS_AW + 1) {1'b0}};
      txts_valid        <= 1'b0;
      txts_tag          <= {BD_MTX_TAG_W{1'b0}};
      txts_time         <= {BD_MTX_TIME_W{1'b0}};
      txts_replay       <= {BD_REPLAY_W{1'b0}};
      bd_mtx_ev_ts_lost <= 1'b0;
    end else begin
      rep_wr <= rep_wr + {{(BD_MTX_TXTS_AW - 2) {1'b0}}, rep_push};
      rep_rd <= rep_rd + {{(BD_MTX_TXTS_AW - 1) {1'b0}}, rep_pop};
      rep_fill          <= rep_fill + {{(BD_MTX_TXTS_AW - 1) {1'b0}}, rep_push}
                           - {{BD_MTX_TXTS_AW{1'b0}}, rep_pop};
      txts_valid <= rep_pop;
      bd_mtx_ev_ts_lost <= ~room & (rep_in != FIRE_NONE);
      if (rep_pop) begin
        {txts_time, txts_replay, txts_tag} <= rep_mem[rep_rd];
      end
    end
  end

  // Report storage needs no reset
  always @(posedge clk) begin
    if (rep_push != FIRE_NONE) rep_mem[rep_wr] <= {time_s3, tags_s3[0+:ENTRY_W]};
    if (rep_push == FIRE_MAX) rep_mem[rep_wr+1'b1] <= {time_s3, tags_s3[ENTRY_W+:ENTRY_W]};
  end

endmodule
