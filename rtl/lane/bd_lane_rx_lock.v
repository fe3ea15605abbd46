// Lane RX marker lock and BIP check

module bd_lane_rx_lock (
    clk,
    rst_n,
    window_s4,
    hit_s4,
    first_hit_s4,
    first_off_s4,
    second_hit_s4,
    second_off_s4,
    cfg_rx_mk_period_log2,
    cfg_lock_good,
    cfg_lock_bad,
    group_aligned,
    verdict_valid,
    verdict_good,
    force_relock,
    watch_off,
    lock,
    lane_id,
    mk_evt,
    mk_off,
    ev_bad_mk,
    ev_bip_err
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer TRACKS = BD_LANE_TRACKS;
  localparam integer TRACK_W = $clog2(TRACKS);

  input wire clk;
  input wire rst_n;
  input wire [2 * BD_LANE_W-1:0] window_s4;
  input wire [BD_LANE_W-1:0] hit_s4;
  input wire first_hit_s4;
  input wire [BD_LANE_OFF_W-1:0] first_off_s4;
  input wire second_hit_s4;
  input wire [BD_LANE_OFF_W-1:0] second_off_s4;
  input wire [BD_LANE_PERIOD_LOG2_W-1:0] cfg_rx_mk_period_log2;
  input wire [BD_LANE_LOCK_CNT_W-1:0] cfg_lock_good;
  input wire [BD_LANE_LOCK_CNT_W-1:0] cfg_lock_bad;
  input wire group_aligned;
  input wire verdict_valid;
  input wire verdict_good;
  input wire force_relock;
  output wire [BD_LANE_OFF_W-1:0] watch_off;
  output wire lock;
  output reg [BD_LANE_ID_W-1:0] lane_id;
  output wire mk_evt;
  output wire [BD_LANE_OFF_W-1:0] mk_off;
  output wire ev_bad_mk;
  output wire ev_bip_err;

  localparam [BD_LANE_DIST_W-1:0] WORD_BITS = 23'd125;

  // Marker distance in lane bits
  wire [3:0] period_log2 = (cfg_rx_mk_period_log2 < BD_MK_PERIOD_LOG2_MIN) ? BD_MK_PERIOD_LOG2_MIN :
      (cfg_rx_mk_period_log2 > 4'd13) ? 4'd13 : cfg_rx_mk_period_log2;
  wire [BD_LANE_DIST_W-1:0] period = BD_LANE_CW_BITS[BD_LANE_DIST_W-1:0] << period_log2;
  wire [BD_LANE_DIST_W-1:0] step = period - WORD_BITS;

  // Split the marker distance into whole words and the bits left over
  reg [BD_LANE_WORD_CNT_W+BD_LANE_OFF_W-1:0] period_split;
  always @(*) begin
    case (period_log2)
      4'd2: period_split = {16'd21, 7'd95};
      4'd3: period_split = {16'd43, 7'd65};
      4'd4: period_split = {16'd87, 7'd5};
      4'd5: period_split = {16'd174, 7'd10};
      4'd6: period_split = {16'd348, 7'd20};
      4'd7: period_split = {16'd696, 7'd40};
      4'd8: period_split = {16'd1392, 7'd80};
      4'd9: period_split = {16'd2785, 7'd35};
      4'd10: period_split = {16'd5570, 7'd70};
      4'd11: period_split = {16'd11141, 7'd15};
      4'd12: period_split = {16'd22282, 7'd30};
      default: period_split = {16'd44564, 7'd60};
    endcase
  end

  wire [3:0] need_good = (cfg_lock_good == 4'd0) ? 4'd1 : cfg_lock_good;
  wire [3:0] need_bad = (cfg_lock_bad == 4'd0) ? 4'd1 : cfg_lock_bad;

  reg [1:0] state;
  reg [BD_LANE_DIST_W-1:0] remain;
  reg [3:0] bad_count;
  reg aligned_d;

  // Look at the expected marker position
  wire expect_here = (state != BD_LOCK_SEARCH) && (remain < WORD_BITS);
  wire [6:0] expect_off = remain[6:0];
  wire [7:0] expect_base = {1'b0, expect_off};
  wire [2:0] expect_lane = window_s4[expect_base+8'd64+:3];
  wire [7:0] expect_bip_field = window_s4[expect_base+8'd72+:8];
  wire raw_good = hit_s4[expect_off] && (expect_lane == lane_id);

  // Follow every hit to the next marker position
  wire [7:0] first_base = {1'b0, first_off_s4};
  wire [7:0] second_base = {1'b0, second_off_s4};
  wire [2:0] first_lane = window_s4[first_base+8'd64+:3];
  wire [2:0] second_lane = window_s4[second_base+8'd64+:3];
  wire searching = (state == BD_LOCK_SEARCH);
  wire [BD_LANE_DIST_W-1:0] first_remain = {{(BD_LANE_DIST_W - 7) {1'b0}}, first_off_s4} + step;
  wire [BD_LANE_DIST_W-1:0] second_remain = {{(BD_LANE_DIST_W - 7) {1'b0}}, second_off_s4} + step;
  wire found;
  wire [BD_LANE_OFF_W-1:0] found_off;
  wire [BD_LANE_ID_W-1:0] found_lane;
  bd_lane_rx_track #(
      .DEPTH  (TRACKS),
      .DEPTH_W(TRACK_W)
  ) u_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (!searching || force_relock),
      .period_words(period_split[BD_LANE_OFF_W+:BD_LANE_WORD_CNT_W]),
      .period_rest (period_split[BD_LANE_OFF_W-1:0]),
      .need_good   (need_good),
      .first_hit   (first_hit_s4),
      .first_off   (first_off_s4),
      .first_lane  (first_lane),
      .second_hit  (second_hit_s4),
      .second_off  (second_off_s4),
      .second_lane (second_lane),
      .found       (found),
      .found_off   (found_off),
      .found_lane  (found_lane)
  );

  // Tell the search which offset the next word is judged at
  // The period is not added after an expected marker, because markers are at least
  // 2,720 bits apart and the word that follows one is never judged.
  assign watch_off = expect_off - WORD_BITS[6:0];

  wire locked = (state == BD_LOCK_LOCKED);

  // Judge markers by the raw match until the lanes are aligned, then by the
  // post-FEC verdict only, because correctable errors often hit the marker.
  wire judge_raw = locked && expect_here && !group_aligned;
  wire judge_verdict = locked && group_aligned && aligned_d && verdict_valid;
  wire judged_bad = (judge_raw && !raw_good) || (judge_verdict && !verdict_good);
  wire judged_good = (judge_raw && raw_good) || (judge_verdict && verdict_good);
  wire lose_lock = judged_bad && (bad_count + 4'd1 >= need_bad);

  // Start the verdict count afresh once the lanes are aligned
  wire verdict_start = group_aligned && !aligned_d;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aligned_d <= 1'b0;
    else aligned_d <= group_aligned;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= BD_LOCK_SEARCH;
      remain <= {BD_LANE_DIST_W{1'b0}};
      bad_count <= 4'd0;
      lane_id <= 3'd0;
    end else if (force_relock) begin
      state <= BD_LOCK_SEARCH;
      bad_count <= 4'd0;
    end else begin
      case (state)
        BD_LOCK_SEARCH: begin
          if (found) begin
            lane_id <= found_lane;
            remain <= (found_off == first_off_s4) ? first_remain : second_remain;
            bad_count <= 4'd0;
            state <= BD_LOCK_LOCKED;
          end
        end
        default: begin
          remain <= expect_here ? (remain + step) : (remain - WORD_BITS);
          if (lose_lock) begin
            state <= BD_LOCK_SEARCH;
            bad_count <= 4'd0;
          end else if (verdict_start) begin
            bad_count <= 4'd0;
          end else if (judged_bad) begin
            bad_count <= bad_count + 4'd1;
          end else if (judged_good) begin
            bad_count <= 4'd0;
          end
        end
      endcase
    end
  end

  // Check BIP at every expected marker
  // The count starts at the first marker after lock, not at the lock marker, to
  // keep the candidate list out of the BIP timing path. The first check is then
  // at the third marker after lock.
  wire bip_mark = expect_here && locked;
  wire [7:0] bip_done;
  wire bip_done_valid;
  bd_lane_bip u_bip (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (searching),
      .word          (window_s4[124:0]),
      .mark          (bip_mark),
      .mark_pos      (expect_off),
      .bip_done      (bip_done),
      .bip_done_valid(bip_done_valid)
  );

  assign lock = locked;
  assign mk_evt = locked && expect_here;
  assign mk_off = expect_off;
  assign ev_bad_mk = locked && judged_bad;
  assign ev_bip_err = locked && expect_here && bip_done_valid && (expect_bip_field != bip_done);

endmodule
