// Credit counts from received messages

module bd_cbf_tx_msg #(
    parameter integer CLASSES   = 8,
    parameter integer CLASS_W   = 3,
    parameter integer CNT_W     = 16,
    parameter integer MSG_WORDS = 4,
    parameter integer MSG_W     = 48
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      MSG_WORDS-1:0] bd_mrx_msg_valid,
    input  wire [MSG_WORDS*MSG_W-1:0] bd_mrx_msg,
    input  wire                       bd_llr_tx_session_up,
    input  wire                       bd_llr_tx_init_done,
    output reg  [        CLASSES-1:0] msg_update,
    output reg  [  CLASSES*CNT_W-1:0] msg_counts
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_cbf.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MSG_LAG = BD_CBF_MSG_LAG;

  // Message field offsets within a message (payload bit 8 is message bit 0)
  localparam integer MSG_KIND = 0;
  localparam integer MSG_CLASS = BD_MSG_CLASS_LSB - BD_MSG_KIND_LSB;
  localparam integer MSG_COUNT = BD_MSG_COUNT_LSB - BD_MSG_KIND_LSB;

  integer               c;
  integer               i;

  // Take the last count of each class from the messages of a cycle, and note
  // the counts that follow an INIT_ACK in the same beat
  reg     [CLASSES-1:0] beat_update;
  reg     [CLASSES-1:0] beat_after_ack;
  reg     [  CNT_W-1:0] beat_count     [0:CLASSES-1];
  reg     [CLASS_W-1:0] msg_class;
  reg                   msg_ack_seen;
  always @(*) begin
    beat_update    = {CLASSES{1'b0}};
    beat_after_ack = {CLASSES{1'b0}};
    msg_ack_seen   = 1'b0;
    for (c = 0; c < CLASSES; c = c + 1) beat_count[c] = {CNT_W{1'b0}};
    for (i = 0; i < MSG_WORDS; i = i + 1) begin
      msg_class = bd_mrx_msg[MSG_W*i+MSG_CLASS+:CLASS_W];
      if (bd_mrx_msg_valid[i] & (bd_mrx_msg[MSG_W*i+MSG_KIND+:4] == BD_MSG_ACK_CREDIT)) begin
        beat_update[msg_class]    = 1'b1;
        beat_after_ack[msg_class] = msg_ack_seen;
        beat_count[msg_class]     = bd_mrx_msg[MSG_W*i+MSG_COUNT+:CNT_W];
      end
      if (bd_mrx_msg_valid[i] & (bd_mrx_msg[MSG_W*i+MSG_KIND+:4] == BD_MSG_INIT_ACK)) begin
        msg_ack_seen = 1'b1;
      end
    end
  end

  // Delay the counts to the cycle in which retry decides the session on the
  // same messages. Counts are taken while the session is up, and in the cycle
  // the session starts only those after the INIT_ACK.
  reg [CLASSES-1:0] delay_update   [0:MSG_LAG-1];
  reg [CLASSES-1:0] delay_after_ack[0:MSG_LAG-1];
  reg [  CNT_W-1:0] delay_count    [0:MSG_LAG-1] [0:CLASSES-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MSG_LAG; i = i + 1) begin
        delay_update[i]    <= {CLASSES{1'b0}};
        delay_after_ack[i] <= {CLASSES{1'b0}};
        for (c = 0; c < CLASSES; c = c + 1) delay_count[i][c] <= {CNT_W{1'b0}};
      end
    end else begin
      delay_update[0]    <= beat_update;
      delay_after_ack[0] <= beat_after_ack;
      for (c = 0; c < CLASSES; c = c + 1) delay_count[0][c] <= beat_count[c];
      for (i = 1; i < MSG_LAG; i = i + 1) begin
        delay_update[i]    <= delay_update[i-1];
        delay_after_ack[i] <= delay_after_ack[i-1];
        for (c = 0; c < CLASSES; c = c + 1) delay_count[i][c] <= delay_count[i-1][c];
      end
    end
  end

  always @(*) begin
    if (bd_llr_tx_init_done) msg_update = delay_update[MSG_LAG-1] & delay_after_ack[MSG_LAG-1];
    else if (bd_llr_tx_session_up) msg_update = delay_update[MSG_LAG-1];
    else msg_update = {CLASSES{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) msg_counts[CNT_W*c+:CNT_W] = delay_count[MSG_LAG-1][c];
  end

endmodule
