// Lane RX deskew control

module bd_lane_rx_deskew (
    clk,
    rst_n,
    lock,
    lane_id,
    mk_evt,
    mk_off,
    cfg_rx_mk_period_log2,
    aligned,
    delay,
    shift,
    stamp_shift,
    inverse_map,
    skew,
    skew_err,
    force_relock,
    frame_init,
    frame_age
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_LANES-1:0] lock;
  input wire [BD_LANES * BD_LANE_ID_W-1:0] lane_id;
  input wire [BD_LANES-1:0] mk_evt;
  input wire [BD_LANES * BD_LANE_OFF_W-1:0] mk_off;
  input wire [BD_LANE_PERIOD_LOG2_W-1:0] cfg_rx_mk_period_log2;
  output reg aligned;
  output reg [BD_LANES * BD_LANE_SKEW_W-1:0] delay;
  output reg [BD_LANES * BD_LANE_OFF_W-1:0] shift;
  output reg [BD_LANES * BD_LANE_STAMP_W-1:0] stamp_shift;
  output reg [BD_LANES * BD_LANE_ID_W-1:0] inverse_map;
  output reg [BD_LANE_SKEW_W-1:0] skew;
  output reg skew_err;
  output reg force_relock;
  output reg frame_init;
  output reg frame_age;

  parameter integer FIFO_DEPTH = BD_LANE_FIFO_DEPTH;

  localparam [BD_LANE_AGE_W-1:0] AGE_MAX = {BD_LANE_AGE_W{1'b1}};
  localparam [5:0] FIFO_WORDS = FIFO_DEPTH[5:0];

  // Limit the window to under half the marker period, so only one pairing
  // of markers across lanes can fit in it.
  wire [5:0] period_window = (cfg_rx_mk_period_log2 <= 4'd2) ? BD_LANE_SKEW_WIN_P4 :
      (cfg_rx_mk_period_log2 == 4'd3) ? BD_LANE_SKEW_WIN_P8 : BD_LANE_SKEW_WIN_MAX;

  // Keep the window inside the delay FIFO, which a reduced build makes shorter
  wire [5:0] window = (period_window > FIFO_WORDS) ? FIFO_WORDS : period_window;

  reg [1:0] state;
  reg [BD_LANES*BD_LANE_AGE_W-1:0] age;
  reg [BD_LANES*7-1:0] shift_cand;
  reg [BD_LANES-1:0] seen;
  reg evt_d;
  reg [1:0] tries;

  // Place each marker on the aligned word grid
  reg [BD_LANES-1:0] evt_early;
  reg [BD_LANES*7-1:0] evt_shift;
  reg [7:0] start_bit;
  integer lane;
  integer j;
  integer k;
  always @(*) begin
    for (lane = 0; lane < BD_LANES; lane = lane + 1) begin
      start_bit = {1'b0, mk_off[7*lane+:7]} - (lane_id[3*lane+2] ? 8'd5 : 8'd0);
      evt_early[lane] = start_bit[7] || (start_bit == 8'd0);
      evt_shift[7*lane+:7] = evt_early[lane] ? (start_bit[6:0] + 7'd125) : start_bit[6:0];
    end
  end

  // Find the spread of the last markers
  // The lanes are reduced in a pairwise tree, because a scan over the lanes was the longest path
  // of the unit. Node n combines nodes 2n+1 and 2n+2, and the lanes are the leaves.
  localparam integer NODES = 2 * BD_LANES - 1;
  reg [BD_LANE_AGE_W-1:0] node_min[0:NODES-1];
  reg [BD_LANE_AGE_W-1:0] node_max[0:NODES-1];
  integer n;
  always @(*) begin
    for (n = 0; n < BD_LANES; n = n + 1) begin
      node_min[BD_LANES-1+n] = age[BD_LANE_AGE_W*n+:BD_LANE_AGE_W];
      node_max[BD_LANES-1+n] = age[BD_LANE_AGE_W*n+:BD_LANE_AGE_W];
    end
    for (n = BD_LANES - 2; n >= 0; n = n - 1) begin
      node_min[n] = (node_min[2*n+2] < node_min[2*n+1]) ? node_min[2*n+2] : node_min[2*n+1];
      node_max[n] = (node_max[2*n+2] > node_max[2*n+1]) ? node_max[2*n+2] : node_max[2*n+1];
    end
  end
  wire [BD_LANE_AGE_W-1:0] age_min = node_min[0];
  wire [BD_LANE_AGE_W-1:0] age_max = node_max[0];
  wire [BD_LANE_AGE_W-1:0] spread = age_max - age_min;

  // Check that the lane numbers form a permutation
  reg [BD_LANES-1:0] id_seen;
  always @(*) begin
    id_seen = {BD_LANES{1'b0}};
    for (j = 0; j < BD_LANES; j = j + 1) id_seen[lane_id[3*j+:3]] = 1'b1;
  end

  wire all_locked = &lock;
  wire decide = (state == BD_DSK_GATHER) && evt_d && (&seen) && (spread <= window);
  wire give_up = (state == BD_DSK_GATHER) && (tries == BD_LANE_GATHER_TRIES);

  // Age the markers
  reg [BD_LANES*BD_LANE_AGE_W-1:0] age_next;
  reg [BD_LANES*7-1:0] shift_cand_next;
  reg [47:0] delay_next;
  reg [23:0] inverse_map_next;
  always @(*) begin
    age_next = age;
    shift_cand_next = shift_cand;
    delay_next = delay;
    inverse_map_next = inverse_map;
    for (k = 0; k < BD_LANES; k = k + 1) begin
      if (mk_evt[k]) begin
        age_next[BD_LANE_AGE_W*k+:BD_LANE_AGE_W] = {{(BD_LANE_AGE_W - 1) {1'b0}}, evt_early[k]};
        shift_cand_next[7*k+:7] = evt_shift[7*k+:7];
      end else if (age[BD_LANE_AGE_W*k+:BD_LANE_AGE_W] != AGE_MAX) begin
        age_next[BD_LANE_AGE_W*k+:BD_LANE_AGE_W] = age[BD_LANE_AGE_W*k+:BD_LANE_AGE_W] + 1'b1;
      end
      delay_next[6*k+:6] = age[BD_LANE_AGE_W*k+:BD_LANE_AGE_W] - age_min;
      inverse_map_next[3*lane_id[3*k+:3]+:3] = k[2:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= {BD_LANES{AGE_MAX}};
      shift_cand <= {BD_LANES{7'd125}};
      evt_d <= 1'b0;
    end else begin
      age <= age_next;
      shift_cand <= shift_cand_next;
      evt_d <= |mk_evt;
    end
  end

  // Step the deskew state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= BD_DSK_WAIT;
      aligned <= 1'b0;
      seen <= {BD_LANES{1'b0}};
      tries <= 2'd0;
      skew_err <= 1'b0;
      force_relock <= 1'b0;
      frame_init <= 1'b0;
      frame_age <= 1'b0;
      skew <= 6'd0;
      delay <= 48'd0;
      shift <= {8{7'd125}};
      inverse_map <= 24'd0;
    end else begin
      force_relock <= 1'b0;
      frame_init   <= 1'b0;
      case (state)
        BD_DSK_WAIT: begin
          aligned <= 1'b0;
          seen <= {BD_LANES{1'b0}};
          tries <= 2'd0;
          if (all_locked && !force_relock) begin
            if (&id_seen) state <= BD_DSK_GATHER;
            else force_relock <= 1'b1;
          end
        end
        BD_DSK_GATHER: begin
          seen <= seen | mk_evt;
          if (mk_evt[0] && (tries != BD_LANE_GATHER_TRIES)) tries <= tries + 2'd1;
          if (!all_locked) begin
            state <= BD_DSK_WAIT;
          end else if (decide) begin
            state <= BD_DSK_ALIGNED;
            aligned <= 1'b1;
            skew_err <= 1'b0;
            skew <= spread;
            frame_init <= 1'b1;
            frame_age <= age_min[0];
            delay <= delay_next;
            shift <= shift_cand;
            inverse_map <= inverse_map_next;
          end else if (give_up) begin
            state <= BD_DSK_WAIT;
            skew_err <= 1'b1;
            force_relock <= 1'b1;
          end
        end
        default: begin
          if (!all_locked) begin
            state   <= BD_DSK_WAIT;
            aligned <= 1'b0;
          end
        end
      endcase
    end
  end

  // Place the codeword share of each logical lane on the raw lanes
  // The share of a lane starts at bit shift + 5 (lanes 4 to 7) of the older raw word of its
  // pair, and each word of delay puts it 125 bits earlier. Only a lane with no delay, or with
  // one word of delay and a start past bit 125, can start last.
  reg [BD_LANES*BD_LANE_OFF_W-1:0] lane_shift;
  reg [BD_LANES*8-1:0] lane_start;
  reg [BD_LANES*8-1:0] last_cand;
  reg [BD_LANE_ID_W-1:0] phys;
  reg [BD_LANE_SKEW_W-1:0] lane_delay;
  integer m;
  always @(*) begin
    for (m = 0; m < BD_LANES; m = m + 1) begin
      phys = inverse_map[BD_LANE_ID_W*m+:BD_LANE_ID_W];
      lane_shift[BD_LANE_OFF_W*m+:BD_LANE_OFF_W] = shift[BD_LANE_OFF_W*phys+:BD_LANE_OFF_W];
      lane_delay = delay[BD_LANE_SKEW_W*phys+:BD_LANE_SKEW_W];
      lane_start[8*m+:8] = {1'b0, lane_shift[BD_LANE_OFF_W*m+:BD_LANE_OFF_W]} +
          (m >= BD_LANES / 2 ? 8'd5 : 8'd0);
      if (lane_delay == 6'd0) last_cand[8*m+:8] = lane_start[8*m+:8];
      else if (lane_delay == 6'd1 && lane_start[8*m+:8] > 8'd125)
        last_cand[8*m+:8] = lane_start[8*m+:8] - 8'd125;
      else last_cand[8*m+:8] = 8'd0;
    end
  end

  // Find the last start in a pairwise tree
  reg [7:0] node_last[0:NODES-1];
  integer v;
  always @(*) begin
    for (v = 0; v < BD_LANES; v = v + 1) node_last[BD_LANES-1+v] = last_cand[8*v+:8];
    for (v = BD_LANES - 2; v >= 0; v = v - 1) begin
      node_last[v] = (node_last[2*v+2] > node_last[2*v+1]) ? node_last[2*v+2] : node_last[2*v+1];
    end
  end

  reg [7:0] last_start;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_start <= 8'd125;
    else last_start <= node_last[0];
  end

  // Give each lane its stamp shift and cycles
  // A header symbol is stamped by the lane word that holds its first bit, moved on by the skew
  // of its lane. A receiver cannot tell the bit phase that a sender gives a lane from skew on
  // the line, so the lead of a lane on the last start is rounded to whole cycles, and up to 62
  // bits count as phase. The delay FIFO already takes the whole words of the lead, and only the
  // rest, of -130 to 130 bits, is rounded here. The count gives the cycles (0 to 2) by which a
  // stamp is older than the cycle after the newer raw word of the latest lane, and a first bit at
  // aligned bit b is a cycle older again when b + shift is under 125.
  reg signed [8:0] lead_rest;
  reg [BD_LANES*BD_LANE_STAMP_W-1:0] stamp_next;
  reg [1:0] cycles;
  integer w;
  always @(*) begin
    for (w = 0; w < BD_LANES; w = w + 1) begin
      lead_rest = $signed({1'b0, last_start}) - $signed({1'b0, lane_start[8*w+:8]});
      if (lead_rest >= 9'sd63) cycles = 2'd0;
      else if (lead_rest <= -9'sd63) cycles = 2'd2;
      else cycles = 2'd1;
      stamp_next[BD_LANE_STAMP_W*w+:BD_LANE_STAMP_W] = {
        cycles, lane_shift[BD_LANE_OFF_W*w+:BD_LANE_OFF_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp_shift <= {BD_LANES{2'd1, 7'd125}};
    else stamp_shift <= stamp_next;
  end

endmodule
