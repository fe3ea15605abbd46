// Lane RX marker search

module bd_lane_rx_align (
    clk,
    rst_n,
    lane_word,
    watch_off,
    word_s1,
    window_s4,
    hit_s4,
    first_hit_s4,
    first_off_s4,
    second_hit_s4,
    second_off_s4
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_LANE_W-1:0] lane_word;
  input wire [BD_LANE_OFF_W-1:0] watch_off;
  output reg [BD_LANE_W-1:0] word_s1;
  output wire [2 * BD_LANE_W-1:0] window_s4;
  output reg [BD_LANE_W-1:0] hit_s4;
  output reg first_hit_s4;
  output reg [BD_LANE_OFF_W-1:0] first_off_s4;
  output reg second_hit_s4;
  output reg [BD_LANE_OFF_W-1:0] second_off_s4;

  localparam integer FIXED_W = 64;
  localparam integer PIECE_W = 11;
  localparam integer LAST_W = 10;
  localparam integer MISS_W = 7;

  // Count the bits of the fixed field that differ at one offset
  function automatic [MISS_W-1:0] fixed_misses;
    input [FIXED_W-1:0] field;
    reg [FIXED_W-1:0] diff;
    integer b;
    begin
      diff = field ^ BD_MK_FIXED;
      fixed_misses = {MISS_W{1'b0}};
      for (b = 0; b < FIXED_W; b = b + 1) fixed_misses = fixed_misses + {6'd0, diff[b]};
    end
  endfunction

  // Find two fixed-field pieces without errors
  // The six pieces are four of 11 bits and two of 10 bits.
  function automatic two_exact;
    input [FIXED_W-1:0] field;
    reg one;
    reg exact;
    integer q;
    begin
      one = 1'b0;
      two_exact = 1'b0;
      for (q = 0; q < 6; q = q + 1) begin
        if (q < 4) exact = (field[q*PIECE_W+:PIECE_W] == BD_MK_FIXED[q*PIECE_W+:PIECE_W]);
        else exact = (field[44+(q-4)*LAST_W+:LAST_W] == BD_MK_FIXED[44+(q-4)*LAST_W+:LAST_W]);
        two_exact = two_exact || (one && exact);
        one = one || exact;
      end
    end
  endfunction

  // Accept the lane number and its inverted copy
  function automatic lane_ok;
    input [7:0] field;
    begin
      lane_ok = (field[3:0] == ~field[7:4]) && !field[3];
    end
  endfunction

  // Keep the last words
  reg [BD_LANE_W-1:0] word_s2;
  reg [BD_LANE_W-1:0] word_s3;
  reg [BD_LANE_W-1:0] word_s4;
  always @(posedge clk) begin
    word_s1 <= lane_word;
    word_s2 <= word_s1;
    word_s3 <= word_s2;
    word_s4 <= word_s3;
  end

  assign window_s4 = {word_s3, word_s4};
  wire [2*BD_LANE_W-1:0] window_s2 = {word_s1, word_s2};
  wire [2*BD_LANE_W-1:0] window_s3 = {word_s2, word_s3};

  // Screen every offset for a marker candidate
  // At most BD_MK_TOL errors leave at least two of the six pieces of the fixed
  // field exact. Asking for two, not one, keeps a line of pattern fragments from
  // filling the two counting ports below.
  reg [BD_LANE_W-1:0] candidate_s2;
  integer o;
  always @(*) begin
    for (o = 0; o < BD_LANE_W; o = o + 1) begin
      candidate_s2[o] = two_exact(window_s2[o+:FIXED_W]) && lane_ok(window_s2[o+BD_MK_LANE_LSB+:8]);
    end
  end

  reg [BD_LANE_W-1:0] candidate_s3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) candidate_s3 <= {BD_LANE_W{1'b0}};
    else candidate_s3 <= candidate_s2;
  end

  // Pick the two earliest candidates
  // Only these two get the full count, so a marker is missed only when the line
  // puts two screened offsets ahead of it in the same word.
  reg [BD_LANE_W-1:0] seen_one;
  reg [BD_LANE_W-1:0] seen_two;
  reg [BD_LANE_OFF_W-1:0] first_cand;
  reg [BD_LANE_OFF_W-1:0] second_cand;
  reg first_valid;
  reg second_valid;
  integer i;
  always @(*) begin
    seen_one[0] = 1'b0;
    seen_two[0] = 1'b0;
    for (i = 1; i < BD_LANE_W; i = i + 1) begin
      seen_one[i] = seen_one[i-1] || candidate_s3[i-1];
      seen_two[i] = seen_two[i-1] || (seen_one[i-1] && candidate_s3[i-1]);
    end
    first_cand   = {BD_LANE_OFF_W{1'b0}};
    second_cand  = {BD_LANE_OFF_W{1'b0}};
    first_valid  = 1'b0;
    second_valid = 1'b0;
    for (i = 0; i < BD_LANE_W; i = i + 1) begin
      if (candidate_s3[i] && !seen_one[i]) begin
        first_cand  = first_cand | i[BD_LANE_OFF_W-1:0];
        first_valid = 1'b1;
      end
      if (candidate_s3[i] && seen_one[i] && !seen_two[i]) begin
        second_cand  = second_cand | i[BD_LANE_OFF_W-1:0];
        second_valid = 1'b1;
      end
    end
  end

  // Count the errors at both candidates and at the watched offset
  wire [7:0] first_base = {1'b0, first_cand};
  wire [7:0] second_base = {1'b0, second_cand};
  wire [7:0] watch_base = {1'b0, watch_off};
  wire [MISS_W-1:0] first_misses = fixed_misses(window_s3[first_base+:FIXED_W]);
  wire [MISS_W-1:0] second_misses = fixed_misses(window_s3[second_base+:FIXED_W]);
  wire [MISS_W-1:0] watch_misses = fixed_misses(window_s3[watch_base+:FIXED_W]);
  wire first_hit = first_valid && (first_misses <= BD_MK_TOL[MISS_W-1:0]);
  wire second_hit = second_valid && (second_misses <= BD_MK_TOL[MISS_W-1:0]);
  wire watch_hit = (watch_misses <= BD_MK_TOL[MISS_W-1:0]) && lane_ok(
      window_s3[watch_base+8'd64+:8]
  );

  // Report both hits and the watched one
  reg [BD_LANE_W-1:0] hit_s3;
  integer h;
  always @(*) begin
    for (h = 0; h < BD_LANE_W; h = h + 1) begin
      hit_s3[h] = watch_hit && (watch_off == h[BD_LANE_OFF_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s4 <= {BD_LANE_W{1'b0}};
      first_hit_s4 <= 1'b0;
      first_off_s4 <= {BD_LANE_OFF_W{1'b0}};
      second_hit_s4 <= 1'b0;
      second_off_s4 <= {BD_LANE_OFF_W{1'b0}};
    end else begin
      hit_s4 <= hit_s3;
      first_hit_s4 <= first_hit;
      first_off_s4 <= first_cand;
      second_hit_s4 <= second_hit;
      second_off_s4 <= second_cand;
    end
  end

endmodule
