// Lane BIP-8 accumulator

module bd_lane_bip (
    clk,
    rst_n,
    clear,
    word,
    mark,
    mark_pos,
    bip_done,
    bip_done_valid
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [BD_LANE_W-1:0] word;
  input wire mark;
  input wire [BD_LANE_OFF_W-1:0] mark_pos;
  output reg [BD_LANE_BIP_W-1:0] bip_done;
  output reg bip_done_valid;

  reg     [7:0] acc;
  reg     [2:0] phase;
  reg           started;

  // Fold the word into bit phases on either side of the marker start
  reg     [7:0] fold_old;
  reg     [7:0] fold_new;
  integer       i;
  always @(*) begin
    fold_old = 8'd0;
    fold_new = 8'd0;
    for (i = 0; i < 125; i = i + 1) begin
      if (mark && (i >= mark_pos)) fold_new[i%8] = fold_new[i%8] ^ word[i];
      else fold_old[i%8] = fold_old[i%8] ^ word[i];
    end
  end

  // Rotate each fold to the phase of its interval
  reg [7:0] old_part;
  reg [7:0] new_part;
  reg [2:0] b;
  integer n;
  always @(*) begin
    for (n = 0; n < 8; n = n + 1) begin
      b = n[2:0];
      old_part[n] = fold_old[b-phase];
      new_part[n] = fold_new[b+mark_pos[2:0]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= 8'd0;
      phase <= 3'd0;
      started <= 1'b0;
      bip_done <= 8'd0;
      bip_done_valid <= 1'b0;
    end else if (clear) begin
      acc <= 8'd0;
      phase <= 3'd0;
      started <= 1'b0;
      bip_done <= 8'd0;
      bip_done_valid <= 1'b0;
    end else if (mark) begin
      bip_done <= started ? (acc ^ old_part) : 8'd0;
      bip_done_valid <= started;
      acc <= new_part;
      phase <= 3'd5 - mark_pos[2:0];
      started <= 1'b1;
    end else begin
      acc   <= acc ^ old_part;
      phase <= phase + 3'd5;
    end
  end

endmodule
