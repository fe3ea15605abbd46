// Marker candidate tracker properties

module bd_lane_track_props (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic [15:0] period_words,
    input logic [ 6:0] period_rest,
    input logic [15:0] target_word,
    input logic [ 6:0] target_off,
    input logic [ 2:0] target_lane,
    input logic [ 3:0] need_good,
    input logic        first_hit,
    input logic [ 6:0] first_off,
    input logic [ 2:0] first_lane,
    input logic        second_hit,
    input logic [ 6:0] second_off,
    input logic [ 2:0] second_lane
);

  localparam integer DEPTH = 4;

  logic       found;
  logic [6:0] found_off;
  logic [2:0] found_lane;

  bd_lane_rx_track #(
      .DEPTH  (DEPTH),
      .DEPTH_W(2)
  ) u_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .period_words(period_words),
      .period_rest (period_rest),
      .need_good   (need_good),
      .first_hit   (first_hit),
      .first_off   (first_off),
      .first_lane  (first_lane),
      .second_hit  (second_hit),
      .second_off  (second_off),
      .second_lane (second_lane),
      .found       (found),
      .found_off   (found_off),
      .found_lane  (found_lane)
  );

  // Hold configuration and the watched position and lane number, all chosen freely
  // Any marker distance from two words up to the longest is allowed, so the covers
  // are reached in a few cycles.
  logic        started = 1'b0;
  logic [15:0] words_cfg;
  logic [ 6:0] rest_cfg;
  logic [ 3:0] good_cfg;
  logic [15:0] target_word_cfg;
  logic [ 6:0] target_off_cfg;
  logic [ 2:0] lane_cfg;
  always @(posedge clk) begin
    started         <= 1'b1;
    words_cfg       <= period_words;
    rest_cfg        <= period_rest;
    good_cfg        <= need_good;
    target_word_cfg <= target_word;
    target_off_cfg  <= target_off;
    lane_cfg        <= target_lane;
  end

  // Hits arrive in offset order, as the search reports them
  always @(*) begin
    if (!started) assume (!rst_n);
    if (started) assume (period_words == words_cfg);
    if (started) assume (period_rest == rest_cfg);
    if (started) assume (need_good == good_cfg);
    if (started) assume (target_word == target_word_cfg);
    if (started) assume (target_off == target_off_cfg);
    if (started) assume (target_lane == lane_cfg);
    assume ((period_words >= 16'd2) && (period_words <= 16'd44564));
    assume (period_rest < 7'd125);
    assume (target_off < 7'd125);
    assume (need_good >= 4'd2);
    assume (first_off < 7'd125);
    assume (second_off < 7'd125);
    assume (!second_hit || (second_off > first_off));
  end

  // Count words from reset, and place the watched position one marker distance on
  logic [15:0] word_count;
  always @(posedge clk) begin
    if (!rst_n) word_count <= 16'd0;
    else word_count <= word_count + 16'd1;
  end

  wire [7:0] target_sum = {1'b0, target_off} + {1'b0, period_rest};
  wire target_carry = (target_sum >= 8'd125);
  wire [6:0] later_off = target_carry ? target_sum[6:0] - 7'd125 : target_sum[6:0];
  wire [15:0] later_word = target_word + period_words + {15'd0, target_carry};

  // Remember a hit at the watched position since the last clear
  wire first_on_target = first_hit && (word_count == target_word) && (first_off == target_off) &&
      (first_lane == target_lane);
  wire second_on_target = second_hit && (word_count == target_word) &&
      (second_off == target_off) && (second_lane == target_lane);
  logic seen;
  always @(posedge clk) begin
    if (!rst_n || clear) seen <= 1'b0;
    else if (first_on_target || second_on_target) seen <= 1'b1;
  end

  // List entries waiting for the watched position one period on
  logic [DEPTH-1:0] entry_live;
  logic [DEPTH-1:0] entry_on_target;
  logic [29:0] entry;
  integer k;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      entry_live[k] = ((2'(k) - u_track.read_ptr) < u_track.fill[1:0]) || (u_track.fill == 3'd4);
      entry = k[0] ? u_track.odd_mem[k/2] : u_track.even_mem[k/2];
      entry_on_target[k] = (entry[29:14] == later_word) && (entry[13:7] == later_off) &&
          (entry[6:4] == target_lane);
    end
  end

  // Lock is reported only at a hit, and never for a position whose lane number was
  // not seen exactly one marker period earlier
  wire found_on_target = found && (word_count == later_word) && (found_off == later_off) &&
      (found_lane == target_lane);
  always @(posedge clk) begin
    if (started && rst_n) begin
      a_found_at_hit :
      assert (!found || (first_hit && (found_off == first_off) && (found_lane == first_lane)) ||
              (second_hit && (found_off == second_off) && (found_lane == second_lane)));
      a_found_seen : assert (!found_on_target || seen);
      a_word_model : assert (u_track.word == word_count);
      a_fill_bound : assert (u_track.fill <= 3'd4);
      a_pointers : assert (u_track.write_ptr == u_track.read_ptr + u_track.fill[1:0]);
      a_entries_seen : assert (((entry_live & entry_on_target) == 4'd0) || seen);
      c_found : cover (found && (need_good == 4'd2));
      c_found_three : cover (found && (need_good == 4'd3));
    end
  end

endmodule
