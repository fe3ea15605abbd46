// Lane TX beat schedule and marker beat

module bd_lane_tx_sched (
    clk,
    rst_n,
    bd_fenc_req,
    bd_fenc_req_first,
    bd_pcs_tx_beat,
    bd_pcs_tx_beat_mark,
    cfg_mk_period_log2,
    bip,
    bd_lane_req,
    bd_lane_req_reseed,
    bd_lane_mk_debt,
    bd_lane_tx_beat,
    bd_lane_tx_beat_valid,
    bd_lane_tx_beat_marker,
    bd_lane_tx_beat_mark
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bd_fenc_req;
  input wire bd_fenc_req_first;
  input wire [BD_BEAT_W-1:0] bd_pcs_tx_beat;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_pcs_tx_beat_mark;
  input wire [BD_LANE_PERIOD_LOG2_W-1:0] cfg_mk_period_log2;
  input wire [BD_LANES * BD_LANE_BIP_W-1:0] bip;
  output wire bd_lane_req;
  output wire bd_lane_req_reseed;
  output wire bd_lane_mk_debt;
  output reg [BD_BEAT_W-1:0] bd_lane_tx_beat;
  output reg bd_lane_tx_beat_valid;
  output reg bd_lane_tx_beat_marker;
  output reg [BD_BLOCKS_PER_BEAT-1:0] bd_lane_tx_beat_mark;

  localparam integer CW_COUNT_W = 13;

  // Register the request
  reg req_s1;
  reg first_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_s1   <= 1'b0;
      first_s1 <= 1'b0;
    end else begin
      req_s1   <= bd_fenc_req;
      first_s1 <= bd_fenc_req_first;
    end
  end

  // Clamp the marker period to its legal range and register its mask
  // The register keeps the configuration input off the request output. The first codeword
  // after reset is a marker whatever the mask, so the reset value is never used.
  wire [3:0] period_log2 = (cfg_mk_period_log2 < BD_MK_PERIOD_LOG2_MIN) ? BD_MK_PERIOD_LOG2_MIN :
      (cfg_mk_period_log2 > 4'd13) ? 4'd13 : cfg_mk_period_log2;
  reg [CW_COUNT_W-1:0] period_mask;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) period_mask <= {CW_COUNT_W{1'b1}};
    else period_mask <= ({{(CW_COUNT_W - 1) {1'b0}}, 1'b1} << period_log2) - 1'b1;
  end

  // Count codewords and beats
  reg [CW_COUNT_W-1:0] cw_count;
  reg marker_cw;
  reg [2:0] beat_next;
  wire first_req = req_s1 && first_s1;
  wire marker_now = ((cw_count & period_mask) == {CW_COUNT_W{1'b0}});
  wire cw_is_marker = first_req ? marker_now : marker_cw;
  wire [2:0] beat_index = first_req ? 3'd0 : beat_next;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_count  <= {CW_COUNT_W{1'b0}};
      marker_cw <= 1'b0;
      beat_next <= 3'd0;
    end else if (req_s1) begin
      if (first_s1) begin
        cw_count  <= cw_count + 1'b1;
        marker_cw <= marker_now;
      end
      beat_next <= beat_index + 3'd1;
    end
  end

  // Split requests between pcs and the marker group
  wire marker_beat = req_s1 && cw_is_marker && (beat_index == 3'd0);
  assign bd_lane_req = req_s1 && !marker_beat;
  assign bd_lane_req_reseed = req_s1 && cw_is_marker && (beat_index == 3'd1);
  assign bd_lane_mk_debt = marker_beat;

  // Track each request until its beat returns from pcs
  reg [BD_LANE_BEAT_DLY-1:0] pend_valid;
  reg [BD_LANE_BEAT_DLY-1:0] pend_marker;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid  <= {BD_LANE_BEAT_DLY{1'b0}};
      pend_marker <= {BD_LANE_BEAT_DLY{1'b0}};
    end else begin
      pend_valid  <= {pend_valid[BD_LANE_BEAT_DLY-2:0], req_s1};
      pend_marker <= {pend_marker[BD_LANE_BEAT_DLY-2:0], marker_beat};
    end
  end

  // Build the marker group from the lane number and the lane BIP
  reg [1027:0] marker_group;
  reg [ 119:0] marker_bits;
  reg [   7:0] lane_bip;
  integer lane;
  integer bit_index;
  always @(*) begin
    marker_group = 1028'd0;
    for (lane = 0; lane < BD_LANES; lane = lane + 1) begin
      lane_bip = bip[8*lane+:8];
      marker_bits[63:0] = BD_MK_FIXED;
      marker_bits[67:64] = lane[3:0];
      marker_bits[71:68] = ~lane[3:0];
      marker_bits[79:72] = lane_bip;
      marker_bits[87:80] = ~lane_bip;
      marker_bits[119:88] = BD_MK_FIXED2;
      for (bit_index = 0; bit_index < BD_MK_LANE_BITS; bit_index = bit_index + 1) begin
        marker_group[10*(8*(bit_index/10)+lane)+(bit_index%10)] = marker_bits[bit_index];
      end
    end
  end

  // Register the beat to fenc
  wire take_beat = pend_valid[BD_LANE_BEAT_DLY-1];
  wire take_marker = pend_marker[BD_LANE_BEAT_DLY-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_lane_tx_beat_valid  <= 1'b0;
      bd_lane_tx_beat_marker <= 1'b0;
      bd_lane_tx_beat_mark   <= 4'd0;
    end else begin
      bd_lane_tx_beat_valid  <= take_beat;
      bd_lane_tx_beat_marker <= take_beat && take_marker;
      bd_lane_tx_beat_mark   <= (take_beat && !take_marker) ? bd_pcs_tx_beat_mark : 4'd0;
    end
  end

  always @(posedge clk) begin
    if (take_beat) bd_lane_tx_beat <= take_marker ? marker_group : bd_pcs_tx_beat;
  end

endmodule
