// Lane RX PRBS31 checker

module bd_lane_prbs_check (
    clk,
    rst_n,
    enable,
    word_s1,
    error_count,
    prbs_lock
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire [BD_LANE_W-1:0] word_s1;
  output reg [BD_LANE_PRBS_EV_W-1:0] error_count;
  output reg prbs_lock;

  // Predict the word from the last received bits, or from the own state
  // once locked so that every line error is counted once.
  reg  [ 30:0] hist;
  reg  [ 30:0] prev_tail;
  wire [ 30:0] seed = prbs_lock ? hist : prev_tail;
  wire [124:0] predicted;
  wire [ 30:0] hist_next;
  bd_lane_prbs31 u_prbs (
      .hist     (seed),
      .word     (predicted),
      .hist_next(hist_next)
  );

  wire    [124:0] diff = predicted ^ word_s1;
  wire            clean = (diff == 125'd0);

  reg     [124:0] diff_s2;
  reg     [  7:0] ones;
  integer         i;
  always @(*) begin
    ones = 8'd0;
    for (i = 0; i < BD_LANE_W; i = i + 1) ones = ones + {7'd0, diff_s2[i]};
  end

  reg [2:0] clean_run;
  reg [2:0] bad_run;
  reg       lock_s2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_tail <= 31'd0;
      hist <= 31'd0;
      diff_s2 <= 125'd0;
      lock_s2 <= 1'b0;
      clean_run <= 3'd0;
      bad_run <= 3'd0;
      prbs_lock <= 1'b0;
      error_count <= 8'd0;
    end else if (!enable) begin
      prev_tail <= word_s1[124:94];
      diff_s2 <= 125'd0;
      lock_s2 <= 1'b0;
      clean_run <= 3'd0;
      bad_run <= 3'd0;
      prbs_lock <= 1'b0;
      error_count <= 8'd0;
    end else begin
      prev_tail <= word_s1[124:94];
      hist <= hist_next;
      diff_s2 <= diff;
      lock_s2 <= prbs_lock;
      error_count <= lock_s2 ? ones : 8'd0;
      if (!prbs_lock) begin
        clean_run <= clean ? clean_run + 3'd1 : 3'd0;
        if (clean && (clean_run + 3'd1 >= BD_PRBS_LOCK_WORDS)) prbs_lock <= 1'b1;
        bad_run <= 3'd0;
      end else if (lock_s2) begin
        if (ones >= BD_PRBS_BAD_BITS) begin
          bad_run <= bad_run + 3'd1;
          if (bad_run + 3'd1 >= BD_PRBS_LOSS_WORDS) prbs_lock <= 1'b0;
        end else begin
          bad_run <= 3'd0;
        end
      end
    end
  end

endmodule
