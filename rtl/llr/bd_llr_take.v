// Retry sender NACK and ACK selection

module bd_llr_take (
    live,
    seq_acked,
    window_used,
    last_event,
    last_known,
    nack_valid,
    nack_seq,
    nack_event,
    ack_valid,
    ack_seq,
    start_ack_valid,
    start_ack_seq,
    nack_newest,
    nack_take,
    nack_ok,
    nack_pick_seq,
    nack_pick_event,
    ack_move,
    ack_pick
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NACKS = BD_LLR_MSGS + 1;

  input wire live;
  input wire [BD_SEQ_W-1:0] seq_acked;
  input wire [BD_SEQ_W-1:0] window_used;
  input wire [BD_MSG_EVENT_W-1:0] last_event;
  input wire last_known;
  input wire [NACKS-1:0] nack_valid;
  // Only the low bits of a picked sequence number address the count table
  // verilator lint_off UNUSEDSIGNAL
  input wire [NACKS*BD_SEQ_W-1:0] nack_seq;
  // verilator lint_on UNUSEDSIGNAL
  input wire [NACKS*BD_MSG_EVENT_W-1:0] nack_event;
  input wire [BD_LLR_MSGS-1:0] ack_valid;
  input wire [BD_LLR_MSGS*BD_SEQ_W-1:0] ack_seq;
  input wire start_ack_valid;
  input wire [BD_SEQ_W-1:0] start_ack_seq;
  output reg [NACKS-1:0] nack_newest;
  output reg nack_take;
  output reg nack_ok;
  output reg [BD_LLR_CNT_AW-1:0] nack_pick_seq;
  output reg [BD_MSG_EVENT_W-1:0] nack_pick_event;
  output wire ack_move;
  output wire [BD_SEQ_W-1:0] ack_pick;

  // Keep the NACKs of this cycle whose loss-event number is new and whose e lies in [A, N].
  // A corrected copy must be newer than the last number taken, because it can trail the early
  // copy of a later NACK. The early copy in slot 0 need only differ from it, because a damaged
  // early copy can pass its check with any number and must not hold off the NACKs after it.
  reg [NACKS-1:0] nack_pass;
  reg [NACKS-1:0] nack_inside;
  reg [BD_SEQ_W-1:0] nack_offset;
  reg [BD_MSG_EVENT_W-1:0] event_ahead;
  integer n;
  integer j;

  always @(*) begin
    for (n = 0; n < NACKS; n = n + 1) begin
      nack_offset = nack_seq[BD_SEQ_W*n+:BD_SEQ_W] - seq_acked;
      event_ahead = nack_event[BD_MSG_EVENT_W*n+:BD_MSG_EVENT_W] - last_event;
      nack_inside[n] = (nack_offset < window_used);
      nack_pass[n] = nack_valid[n] && (nack_offset <= window_used) &&
          (!last_known || ((n == 0) ? (event_ahead != {BD_MSG_EVENT_W{1'b0}})
                                    : bd_llr_event_newer(event_ahead)));
    end
  end

  // Take the newest of them; copies with equal numbers go by slot
  reg [BD_MSG_EVENT_W-1:0] event_lead;

  always @(*) begin
    for (n = 0; n < NACKS; n = n + 1) begin
      nack_newest[n] = nack_pass[n];
      for (j = 0; j < NACKS; j = j + 1) begin
        event_lead = nack_event[BD_MSG_EVENT_W*j+:BD_MSG_EVENT_W]
            - nack_event[BD_MSG_EVENT_W*n+:BD_MSG_EVENT_W];
        if (nack_pass[j] && bd_llr_event_newer(event_lead)) nack_newest[n] = 1'b0;
      end
    end
    nack_take = 1'b0;
    nack_ok = 1'b0;
    nack_pick_seq = {BD_LLR_CNT_AW{1'b0}};
    nack_pick_event = {BD_MSG_EVENT_W{1'b0}};
    for (n = NACKS - 1; n >= 0; n = n - 1) begin
      if (nack_newest[n]) begin
        nack_take = 1'b1;
        nack_ok = nack_inside[n];
        nack_pick_seq = nack_seq[BD_SEQ_W*n+:BD_LLR_CNT_AW];
        nack_pick_event = nack_event[BD_MSG_EVENT_W*n+:BD_MSG_EVENT_W];
      end
    end
    nack_take = nack_take && live;
    nack_ok   = nack_ok && live;
  end

  // Test the ACKs of the ACK_CREDIT words and that of the START words against (A, N]
  localparam integer ACKS = BD_LLR_MSGS + 1;
  wire [ACKS-1:0] ack_in_valid = {start_ack_valid, ack_valid};
  wire [ACKS*BD_SEQ_W-1:0] ack_in_seq = {start_ack_seq, ack_seq};
  reg [ACKS*BD_SEQ_W-1:0] ack_offset;
  reg [ACKS-1:0] ack_pass;

  always @(*) begin
    for (n = 0; n < ACKS; n = n + 1) begin
      ack_offset[BD_SEQ_W*n+:BD_SEQ_W] = ack_in_seq[BD_SEQ_W*n+:BD_SEQ_W] - seq_acked;
      ack_pass[n] = ack_in_valid[n] && (ack_offset[BD_SEQ_W*n+:BD_SEQ_W] != {BD_SEQ_W{1'b0}}) &&
          (ack_offset[BD_SEQ_W*n+:BD_SEQ_W] <= window_used);
    end
  end

  // Take the one furthest ahead. Every ACK left after the pairwise compare has the same offset,
  // and so the same number, which lets a plain AND-OR select it.
  reg [ACKS-1:0] ack_furthest;
  reg [BD_SEQ_W-1:0] ack_select;

  always @(*) begin
    ack_select = {BD_SEQ_W{1'b0}};
    for (n = 0; n < ACKS; n = n + 1) begin
      ack_furthest[n] = ack_pass[n];
      for (j = 0; j < ACKS; j = j + 1) begin
        if (ack_pass[j] && (ack_offset[BD_SEQ_W*j+:BD_SEQ_W] > ack_offset[BD_SEQ_W*n+:BD_SEQ_W]))
          ack_furthest[n] = 1'b0;
      end
      ack_select = ack_select | ({BD_SEQ_W{ack_furthest[n]}} & ack_in_seq[BD_SEQ_W*n+:BD_SEQ_W]);
    end
  end

  assign ack_move = live && (ack_pass != {ACKS{1'b0}});
  assign ack_pick = ack_select;

endmodule
