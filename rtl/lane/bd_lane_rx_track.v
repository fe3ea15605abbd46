// Lane RX marker candidate tracker

module bd_lane_rx_track (
    clk,
    rst_n,
    clear,
    period_words,
    period_rest,
    need_good,
    first_hit,
    first_off,
    first_lane,
    second_hit,
    second_off,
    second_lane,
    found,
    found_off,
    found_lane
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer DEPTH = BD_LANE_TRACKS;
  parameter integer DEPTH_W = BD_LANE_TRACK_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [BD_LANE_WORD_CNT_W-1:0] period_words;
  input wire [BD_LANE_OFF_W-1:0] period_rest;
  input wire [BD_LANE_LOCK_CNT_W-1:0] need_good;
  input wire first_hit;
  input wire [BD_LANE_OFF_W-1:0] first_off;
  input wire [BD_LANE_ID_W-1:0] first_lane;
  input wire second_hit;
  input wire [BD_LANE_OFF_W-1:0] second_off;
  input wire [BD_LANE_ID_W-1:0] second_lane;
  output wire found;
  output wire [BD_LANE_OFF_W-1:0] found_off;
  output wire [BD_LANE_ID_W-1:0] found_lane;

  localparam [7:0] WORD_BITS = 8'd125;
  localparam [DEPTH_W:0] DEPTH_COUNT = DEPTH[DEPTH_W:0];
  localparam integer HALF = DEPTH / 2;
  localparam integer COUNT_LSB = 0;
  localparam integer LANE_LSB = COUNT_LSB + BD_LANE_LOCK_CNT_W;
  localparam integer OFF_LSB = LANE_LSB + BD_LANE_ID_W;
  localparam integer WORD_LSB = OFF_LSB + BD_LANE_OFF_W;
  localparam integer ENTRY_W = WORD_LSB + BD_LANE_WORD_CNT_W;

  // Candidates in order of their next marker position, kept as word and offset
  // Entries alternate between two banks, so the two oldest are always in different
  // banks and each bank needs one read port and one write port.
  reg [ENTRY_W-1:0] even_mem[0:HALF-1];
  reg [ENTRY_W-1:0] odd_mem[0:HALF-1];
  reg [DEPTH_W-1:0] read_ptr;
  reg [DEPTH_W-1:0] write_ptr;
  reg [DEPTH_W:0] fill;

  // Count words
  // The count wraps at 2^16, which is more than the longest marker distance in
  // words, so distances taken modulo 2^16 stay exact.
  reg [BD_LANE_WORD_CNT_W-1:0] word;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) word <= {BD_LANE_WORD_CNT_W{1'b0}};
    else word <= word + {{(BD_LANE_WORD_CNT_W - 1) {1'b0}}, 1'b1};
  end

  // Read the two oldest candidates
  wire [DEPTH_W-2:0] read_half = read_ptr[DEPTH_W-1:1];
  wire [DEPTH_W-2:0] even_read = read_half + {{(DEPTH_W - 2) {1'b0}}, read_ptr[0]};
  wire [ENTRY_W-1:0] even_entry = even_mem[even_read];
  wire [ENTRY_W-1:0] odd_entry = odd_mem[read_half];
  wire [ENTRY_W-1:0] head = read_ptr[0] ? odd_entry : even_entry;
  wire [ENTRY_W-1:0] next = read_ptr[0] ? even_entry : odd_entry;
  wire [BD_LANE_WORD_CNT_W-1:0] head_word = head[WORD_LSB+:BD_LANE_WORD_CNT_W];
  wire [BD_LANE_WORD_CNT_W-1:0] next_word = next[WORD_LSB+:BD_LANE_WORD_CNT_W];
  wire [BD_LANE_WORD_CNT_W-1:0] head_dist = head_word - word;
  wire [BD_LANE_WORD_CNT_W-1:0] next_dist = next_word - word;
  wire [BD_LANE_OFF_W-1:0] head_off = head[OFF_LSB+:BD_LANE_OFF_W];
  wire [BD_LANE_OFF_W-1:0] next_off = next[OFF_LSB+:BD_LANE_OFF_W];
  wire [BD_LANE_ID_W-1:0] head_lane = head[LANE_LSB+:BD_LANE_ID_W];
  wire [BD_LANE_ID_W-1:0] next_lane = next[LANE_LSB+:BD_LANE_ID_W];
  wire [BD_LANE_LOCK_CNT_W-1:0] head_count = head[COUNT_LSB+:BD_LANE_LOCK_CNT_W];
  wire [BD_LANE_LOCK_CNT_W-1:0] next_count = next[COUNT_LSB+:BD_LANE_LOCK_CNT_W];

  // Take out candidates whose position is in this word or already passed
  wire head_valid = (fill != {(DEPTH_W + 1) {1'b0}});
  wire next_valid = (fill > {{DEPTH_W{1'b0}}, 1'b1});
  wire head_here = head_valid && (head_word == word);
  wire next_here = next_valid && (next_word == word);
  wire head_pop = head_here || (head_valid && (head_dist > period_words));
  wire next_pop = head_pop && (next_here || (next_valid && (next_dist > period_words)));

  // Continue a candidate when a hit lands on its position with its lane number
  wire first_on_head = head_here && (head_off == first_off) && (head_lane == first_lane);
  wire first_on_next = next_here && (next_off == first_off) && (next_lane == first_lane);
  wire second_on_head = head_here && (head_off == second_off) && (head_lane == second_lane);
  wire second_on_next = next_here && (next_off == second_off) && (next_lane == second_lane);
  wire [BD_LANE_LOCK_CNT_W-1:0] first_count = first_on_head ? head_count + 4'd1 :
      first_on_next ? next_count + 4'd1 : 4'd1;
  wire [BD_LANE_LOCK_CNT_W-1:0] second_count = second_on_head ? head_count + 4'd1 :
      second_on_next ? next_count + 4'd1 : 4'd1;

  // Report the first candidate that reaches the lock count
  wire first_done = first_hit && (first_count >= need_good);
  wire second_done = second_hit && (second_count >= need_good);
  assign found = !clear && (first_done || second_done);
  assign found_off = first_done ? first_off : second_off;
  assign found_lane = first_done ? first_lane : second_lane;

  // Store new hits while there is room
  // A hit that finds the list full is dropped. Its own marker is then found
  // again one marker period later, unless the list is still full.
  wire [DEPTH_W:0] pops = {{DEPTH_W{1'b0}}, head_pop} + {{DEPTH_W{1'b0}}, next_pop};
  wire [DEPTH_W:0] room = DEPTH_COUNT - fill + pops;
  wire first_push = first_hit && (room != {(DEPTH_W + 1) {1'b0}});
  wire second_push = second_hit && (room > {{DEPTH_W{1'b0}}, first_push});
  wire [DEPTH_W-1:0] second_ptr = write_ptr + {{(DEPTH_W - 1) {1'b0}}, first_push};

  // Place each hit one marker distance on
  wire [7:0] first_sum = {1'b0, first_off} + {1'b0, period_rest};
  wire [7:0] second_sum = {1'b0, second_off} + {1'b0, period_rest};
  wire first_carry = (first_sum >= WORD_BITS);
  wire second_carry = (second_sum >= WORD_BITS);
  wire [6:0] first_due_off = first_carry ? first_sum[6:0] - WORD_BITS[6:0] : first_sum[6:0];
  wire [6:0] second_due_off = second_carry ? second_sum[6:0] - WORD_BITS[6:0] : second_sum[6:0];
  wire [BD_LANE_WORD_CNT_W-1:0] ahead = word + period_words;
  wire [BD_LANE_WORD_CNT_W-1:0] first_due_word = ahead + {{(BD_LANE_WORD_CNT_W - 1) {1'b0}}, first_carry};
  wire [BD_LANE_WORD_CNT_W-1:0] second_due_word = ahead + {{(BD_LANE_WORD_CNT_W - 1) {1'b0}}, second_carry};
  wire [DEPTH_W:0] pushes = {{DEPTH_W{1'b0}}, first_push} + {{DEPTH_W{1'b0}}, second_push};

  // Send each push to the bank of its slot
  wire [ENTRY_W-1:0] first_entry = {first_due_word, first_due_off, first_lane, first_count};
  wire [ENTRY_W-1:0] second_entry = {second_due_word, second_due_off, second_lane, second_count};
  wire first_to_even = first_push && !write_ptr[0];
  wire first_to_odd = first_push && write_ptr[0];
  wire even_write = first_to_even || (second_push && !second_ptr[0]);
  wire odd_write = first_to_odd || (second_push && second_ptr[0]);
  wire [DEPTH_W-2:0] even_slot = first_to_even ? write_ptr[DEPTH_W-1:1] : second_ptr[DEPTH_W-1:1];
  wire [DEPTH_W-2:0] odd_slot = first_to_odd ? write_ptr[DEPTH_W-1:1] : second_ptr[DEPTH_W-1:1];

  always @(posedge clk) begin
    if (even_write) even_mem[even_slot] <= first_to_even ? first_entry : second_entry;
    if (odd_write) odd_mem[odd_slot] <= first_to_odd ? first_entry : second_entry;
  end

  // Move the pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= {DEPTH_W{1'b0}};
      write_ptr <= {DEPTH_W{1'b0}};
      fill <= {(DEPTH_W + 1) {1'b0}};
    end else if (clear) begin
      read_ptr <= {DEPTH_W{1'b0}};
      write_ptr <= {DEPTH_W{1'b0}};
      fill <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      read_ptr <= read_ptr + pops[DEPTH_W-1:0];
      write_ptr <= write_ptr + pushes[DEPTH_W-1:0];
      fill <= fill - pops + pushes;
    end
  end

endmodule
