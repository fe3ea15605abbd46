// Lane RX marker search over all bit offsets

module bd_lane_rx_align (
    clk,
    rst_n,
    lane_word,
    word_s1,
    window_s4,
    hit_s4,
    any_hit_s4,
    first_off_s4
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_LANE_W-1:0] lane_word;
  output reg [BD_LANE_W-1:0] word_s1;
  output wire [2 * BD_LANE_W-1:0] window_s4;
  output reg [BD_LANE_W-1:0] hit_s4;
  output reg any_hit_s4;
  output reg [BD_LANE_OFF_W-1:0] first_off_s4;

  localparam integer GROUP_W = 16;
  localparam [2:0] POP_SAT = 3'd5;

  // Count the ones of a 16-bit group, saturated above the tolerance
  function automatic [2:0] pop_group;
    input [GROUP_W-1:0] bits;
    reg [4:0] total;
    integer b;
    begin
      total = 5'd0;
      for (b = 0; b < GROUP_W; b = b + 1) total = total + {4'd0, bits[b]};
      pop_group = (total > {2'd0, POP_SAT}) ? POP_SAT : total[2:0];
    end
  endfunction

  // Keep the last words
  reg [124:0] word_s2;
  reg [124:0] word_s3;
  reg [124:0] word_s4;
  always @(posedge clk) begin
    word_s1 <= lane_word;
    word_s2 <= word_s1;
    word_s3 <= word_s2;
    word_s4 <= word_s3;
  end

  assign window_s4 = {word_s3, word_s4};
  wire [195:0] window_s2 = {word_s1[70:0], word_s2};

  // Compare the fixed field at every offset of the older word, then sum
  // the saturated group counts in the next stage
  localparam integer POP_ALL_W = BD_LANE_POP_GROUPS * BD_LANE_POP_W;
  wire [BD_LANE_W-1:0] hit_s3;

  genvar o;
  generate
    for (o = 0; o < BD_LANE_W; o = o + 1) begin : g_offset
      wire [63:0] diff = window_s2[o+:64] ^ BD_MK_FIXED;
      wire [7:0] lane_field = window_s2[o+BD_MK_LANE_LSB+:8];
      wire [POP_ALL_W-1:0] pop_s2 = {
        pop_group(diff[48+:GROUP_W]),
        pop_group(diff[32+:GROUP_W]),
        pop_group(diff[16+:GROUP_W]),
        pop_group(diff[0+:GROUP_W])
      };
      wire lane_ok_s2 = (lane_field[3:0] == ~lane_field[7:4]) && !lane_field[3];

      reg [POP_ALL_W-1:0] pop_s3;
      reg lane_ok_s3;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pop_s3 <= {POP_ALL_W{1'b1}};
          lane_ok_s3 <= 1'b0;
        end else begin
          pop_s3 <= pop_s2;
          lane_ok_s3 <= lane_ok_s2;
        end
      end

      wire [4:0] mismatch = {2'd0, pop_s3[0+:3]} + {2'd0, pop_s3[3+:3]} +
          {2'd0, pop_s3[6+:3]} + {2'd0, pop_s3[9+:3]};
      assign hit_s3[o] = (mismatch <= BD_MK_TOL[4:0]) && lane_ok_s3;
    end
  endgenerate

  // Encode the earliest hit
  reg [6:0] first_off_s3;
  integer i;
  always @(*) begin
    first_off_s3 = 7'd0;
    for (i = BD_LANE_W - 1; i >= 0; i = i - 1) begin
      if (hit_s3[i]) first_off_s3 = i[6:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s4 <= {BD_LANE_W{1'b0}};
      any_hit_s4 <= 1'b0;
      first_off_s4 <= 7'd0;
    end else begin
      hit_s4 <= hit_s3;
      any_hit_s4 <= |hit_s3;
      first_off_s4 <= first_off_s3;
    end
  end

endmodule
