// MAC transmit time stamps

module bd_mtx_ts (
    clk,
    rst_n,
    bd_mtx_group_tag_push,
    bd_mtx_group_tag,
    bd_fenc_ts_fire,
    time_now,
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

  // report
  output reg txts_valid;
  output reg [BD_MTX_TAG_W-1:0] txts_tag;
  output reg [BD_MTX_TIME_W-1:0] txts_time;
  output reg [BD_REPLAY_W-1:0] txts_replay;
  output reg bd_mtx_ev_ts_lost;

  localparam integer ENTRY_W = BD_MTX_TAG_ENTRY_W;
  localparam integer TAGS_W = BD_MTX_FIXES * ENTRY_W;
  localparam integer REPORT_W = BD_MTX_TIME_W + ENTRY_W;
  localparam integer LANE_LAT = BD_LANE_TX_LAT;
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

  // Delay each fire to the cycle in which its START symbol leaves the lanes, and take the
  // counter there. A stamp worked out ahead from an offset would miss a load or an increment
  // write that falls in between.
  reg [BD_MTX_FIRE_W-1:0] fire_delay[0:LANE_LAT-1];
  reg [TAGS_W-1:0] tags_delay[0:LANE_LAT-1];
  integer d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < LANE_LAT; d = d + 1) begin
        fire_delay[d] <= {BD_MTX_FIRE_W{1'b0}};
        tags_delay[d] <= {TAGS_W{1'b0}};
      end
    end else begin
      fire_delay[0] <= fire_ok;
      tags_delay[0] <= {tag_mem[tag_rd+1'b1], tag_mem[tag_rd]};
      for (d = 1; d < LANE_LAT; d = d + 1) begin
        fire_delay[d] <= fire_delay[d-1];
        tags_delay[d] <= tags_delay[d-1];
      end
    end
  end

  wire [BD_MTX_FIRE_W-1:0] fire_out = fire_delay[LANE_LAT-1];
  wire [TAGS_W-1:0] tags_out = tags_delay[LANE_LAT-1];

  // Report queue, one stamp a cycle
  reg [REPORT_W-1:0] rep_mem[0:BD_MTX_TXTS_DEPTH-1];
  reg [BD_MTX_TXTS_AW-1:0] rep_wr;
  reg [BD_MTX_TXTS_AW-1:0] rep_rd;
  reg [BD_MTX_TXTS_AW:0] rep_fill;
  wire [BD_MTX_FIRE_W-1:0] rep_in = (fire_out > FIRE_MAX) ? FIRE_MAX : fire_out;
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
    if (rep_push != FIRE_NONE) rep_mem[rep_wr] <= {time_now, tags_out[0+:ENTRY_W]};
    if (rep_push == FIRE_MAX) rep_mem[rep_wr+1'b1] <= {time_now, tags_out[ENTRY_W+:ENTRY_W]};
  end

endmodule
