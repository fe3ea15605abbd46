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
    late_shift,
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
  output reg [BD_LANE_OFF_W-1:0] late_shift;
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

  // Find the spread of the last markers and the bit shift of the latest lane
  // Shifts run from 1 to 125 and a word of delay is worth 125 bits, so the latest lane is the
  // undelayed lane with the largest shift. The lanes are reduced in a pairwise tree, because a
  // scan over the lanes was the longest path of the unit. Node n combines nodes 2n+1 and 2n+2,
  // and the lanes are the leaves.
  localparam integer NODES = 2 * BD_LANES - 1;
  reg [BD_LANE_AGE_W-1:0] node_min[0:NODES-1];
  reg [BD_LANE_AGE_W-1:0] node_max[0:NODES-1];
  reg [BD_LANE_OFF_W-1:0] node_shift[0:NODES-1];
  integer n;
  always @(*) begin
    for (n = 0; n < BD_LANES; n = n + 1) begin
      node_min[BD_LANES-1+n] = age[BD_LANE_AGE_W*n+:BD_LANE_AGE_W];
      node_max[BD_LANES-1+n] = age[BD_LANE_AGE_W*n+:BD_LANE_AGE_W];
      node_shift[BD_LANES-1+n] = shift_cand[BD_LANE_OFF_W*n+:BD_LANE_OFF_W];
    end
    for (n = BD_LANES - 2; n >= 0; n = n - 1) begin
      node_min[n] = (node_min[2*n+2] < node_min[2*n+1]) ? node_min[2*n+2] : node_min[2*n+1];
      node_max[n] = (node_max[2*n+2] > node_max[2*n+1]) ? node_max[2*n+2] : node_max[2*n+1];
      if (node_min[2*n+1] < node_min[2*n+2]) node_shift[n] = node_shift[2*n+1];
      else if (node_min[2*n+2] < node_min[2*n+1]) node_shift[n] = node_shift[2*n+2];
      else if (node_shift[2*n+2] > node_shift[2*n+1]) node_shift[n] = node_shift[2*n+2];
      else node_shift[n] = node_shift[2*n+1];
    end
  end
  wire [BD_LANE_AGE_W-1:0] age_min = node_min[0];
  wire [BD_LANE_AGE_W-1:0] age_max = node_max[0];
  wire [BD_LANE_AGE_W-1:0] spread = age_max - age_min;
  wire [BD_LANE_OFF_W-1:0] late_shift_next = node_shift[0];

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
      late_shift <= 7'd125;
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
            late_shift <= late_shift_next;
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

endmodule
