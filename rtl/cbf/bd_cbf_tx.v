// Credit flow control transmit side

module bd_cbf_tx #(
    parameter integer CLASSES   = 8,
    parameter integer CLASS_W   = 3,
    parameter integer SEGS      = 8,
    parameter integer SEG_W     = 128,
    parameter integer EMPTY_W   = 4,
    parameter integer TAG_W     = 16,
    parameter integer CNT_W     = 16,
    parameter integer BUF_W     = 15,
    parameter integer MSG_WORDS = 4,
    parameter integer MSG_W     = 48,
    parameter integer EV_W      = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       cfg_credit_en,
    input  wire [  CLASSES*BUF_W-1:0] cfg_cbf_tx_buf,
    // client TX bus
    input  wire                       tx_valid,
    output wire                       tx_ready,
    input  wire [     SEGS*SEG_W-1:0] tx_data,
    input  wire [           SEGS-1:0] tx_sop,
    input  wire [           SEGS-1:0] tx_eop,
    input  wire [           SEGS-1:0] tx_err,
    input  wire [   SEGS*EMPTY_W-1:0] tx_empty,
    input  wire [   SEGS*CLASS_W-1:0] tx_class,
    input  wire [           SEGS-1:0] tx_ts_req,
    input  wire [     SEGS*TAG_W-1:0] tx_ts_tag,
    output reg  [        CLASSES-1:0] tx_credit_ok,
    // TX bus to retry
    output reg                        bd_cbf_tx_valid,
    input  wire                       bd_llr_tx_ready,
    output reg  [     SEGS*SEG_W-1:0] bd_cbf_tx_data,
    output reg  [           SEGS-1:0] bd_cbf_tx_sop,
    output reg  [           SEGS-1:0] bd_cbf_tx_eop,
    output reg  [           SEGS-1:0] bd_cbf_tx_err,
    output reg  [   SEGS*EMPTY_W-1:0] bd_cbf_tx_empty,
    output reg  [   SEGS*CLASS_W-1:0] bd_cbf_tx_class,
    output reg  [           SEGS-1:0] bd_cbf_tx_ts_req,
    output reg  [     SEGS*TAG_W-1:0] bd_cbf_tx_ts_tag,
    // released counts from the partner
    input  wire [      MSG_WORDS-1:0] bd_mrx_msg_valid,
    input  wire [MSG_WORDS*MSG_W-1:0] bd_mrx_msg,
    input  wire                       bd_llr_tx_session_up,
    input  wire                       bd_llr_tx_init_done,
    output reg  [           EV_W-1:0] bd_cbf_ev_drop
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_cbf.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HELD_W = BD_CBF_HELD_W;
  localparam integer SEGCNT_W = BD_CBF_SEGCNT_W;
  localparam integer UNITS_W = BD_CBF_UNITS_W;
  localparam integer INDEX_W = BD_CBF_SEG_INDEX_W;
  localparam integer ENDS = 2;
  localparam [HELD_W-1:0] ONE_FRAME = {{(HELD_W - UNITS_W) {1'b0}}, BD_CBF_FRAME_UNITS};
  localparam [HELD_W-1:0] TWO_FRAMES = {ONE_FRAME[HELD_W-2:0], 1'b0};
  localparam [SEGCNT_W-1:0] SEGCNT_MAX = {SEGCNT_W{1'b1}};
  localparam [SEGCNT_W:0] UNIT_ROUND = {
    {(SEGCNT_W + 1 - BD_CBF_UNIT_SEGS_LOG2) {1'b0}}, {BD_CBF_UNIT_SEGS_LOG2{1'b1}}
  };

  // Message field offsets within a message (payload bit 8 is message bit 0)
  localparam integer MSG_KIND = 0;
  localparam integer MSG_CLASS = BD_MSG_CLASS_LSB - BD_MSG_KIND_LSB;
  localparam integer MSG_COUNT = BD_MSG_COUNT_LSB - BD_MSG_KIND_LSB;

  integer                    s;
  integer                    c;
  integer                    e;
  integer                    i;

  // Per-class accounts
  reg     [       CNT_W-1:0] charged_q                           [0:CLASSES-1];
  reg     [       CNT_W-1:0] released_q                          [0:CLASSES-1];
  reg     [       BUF_W-1:0] buf_q                               [0:CLASSES-1];
  reg     [      HELD_W-1:0] held_q                              [0:CLASSES-1];
  reg     [     CLASSES-1:0] class_open_q;

  // Update pipeline
  reg     [     CLASSES-1:0] update_valid_s1;
  reg     [       CNT_W-1:0] update_count_s1                     [0:CLASSES-1];
  reg     [        ENDS-1:0] end_valid_s1;
  reg     [ENDS*CLASS_W-1:0] end_class_s1;
  reg     [ENDS*UNITS_W-1:0] end_refund_s1;
  reg     [      HELD_W-1:0] adjust_s2                           [0:CLASSES-1];
  reg     [     UNITS_W-1:0] refund_s2                           [0:CLASSES-1];
  reg     [     CLASSES-1:0] open_s2;

  // Frame in progress on the client bus
  reg                        frame_open_q;
  reg                        frame_drop_q;
  reg                        frame_charged_q;
  reg     [     CLASS_W-1:0] frame_class_q;
  reg     [    SEGCNT_W-1:0] frame_segs_q;

  // Ready passes through, the beat is taken into the output stage
  wire                       accept = tx_valid & bd_llr_tx_ready;
  assign tx_ready = bd_llr_tx_ready;

  // Gate levels from the held balance
  reg [CLASSES-1:0] held_one;
  reg [CLASSES-1:0] held_two;
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      held_one[c] = ~held_q[c][HELD_W-1] & (held_q[c] >= ONE_FRAME);
      held_two[c] = ~held_q[c][HELD_W-1] & (held_q[c] >= TWO_FRAMES);
    end
  end

  // Walk the beat: gate each start, mark the segments of dropped frames and
  // collect up to two frame ends
  reg                    walk_open;
  reg                    walk_drop;
  reg                    walk_charged;
  reg                    walk_from_base;
  reg [     CLASS_W-1:0] walk_class;
  reg [      SEGCNT_W:0] walk_segs;
  reg [      SEGCNT_W:0] walk_line_segs;
  reg [      SEGCNT_W:0] walk_units_wide;
  reg [     UNITS_W-1:0] walk_units;
  reg [     INDEX_W-1:0] walk_first;
  reg [     INDEX_W-1:0] walk_index;
  reg                    walk_gate;
  reg [     CLASSES-1:0] beat_started;
  reg [   CLASSES*2-1:0] beat_charges;
  reg [   CLASSES*2-1:0] beat_starts;
  reg [        SEGS-1:0] beat_keep;
  reg [        SEGS-1:0] beat_dropped;
  reg [        SEGS-1:0] beat_sop;
  reg [        EV_W-1:0] beat_drops;
  reg [        ENDS-1:0] beat_end_valid;
  reg [ENDS*CLASS_W-1:0] beat_end_class;
  reg [ENDS*UNITS_W-1:0] beat_end_refund;
  reg [             1:0] beat_ends;
  reg [    SEGCNT_W-1:0] walk_segs_next;

  always @(*) begin
    walk_open       = frame_open_q;
    walk_drop       = frame_drop_q;
    walk_charged    = frame_charged_q;
    walk_class      = frame_class_q;
    walk_from_base  = frame_open_q;
    walk_first      = {INDEX_W{1'b0}};
    walk_index      = {INDEX_W{1'b0}};
    walk_gate       = 1'b1;
    walk_segs       = {(SEGCNT_W + 1) {1'b0}};
    walk_line_segs  = {(SEGCNT_W + 1) {1'b0}};
    walk_units_wide = {(SEGCNT_W + 1) {1'b0}};
    walk_units      = {UNITS_W{1'b0}};
    beat_started    = {CLASSES{1'b0}};
    beat_charges    = {(CLASSES * 2) {1'b0}};
    beat_starts     = {(CLASSES * 2) {1'b0}};
    beat_keep       = {SEGS{1'b0}};
    beat_dropped    = {SEGS{1'b0}};
    beat_sop        = {SEGS{1'b0}};
    beat_drops      = {EV_W{1'b0}};
    beat_end_valid  = {ENDS{1'b0}};
    beat_end_class  = {(ENDS * CLASS_W) {1'b0}};
    beat_end_refund = {(ENDS * UNITS_W) {1'b0}};
    beat_ends       = 2'd0;
    for (s = 0; s < SEGS; s = s + 1) begin
      walk_index = s[INDEX_W-1:0];

      // Gate a start against the balance left by earlier starts of the beat
      if (tx_sop[s] & ~walk_open) begin
        walk_class = tx_class[CLASS_W*s+:CLASS_W];
        walk_gate = class_open_q[walk_class] &
            (beat_started[walk_class] ? held_two[walk_class] : held_one[walk_class]);
        walk_drop = cfg_credit_en & ~walk_gate;
        if (~beat_starts[2*walk_class+1]) begin
          beat_starts[2*walk_class+:2] = beat_starts[2*walk_class+:2] + 2'd1;
        end
        walk_charged = cfg_credit_en & walk_gate;
        if (walk_charged) begin
          beat_started[walk_class] = 1'b1;
          beat_charges[2*walk_class+:2] = beat_charges[2*walk_class+:2] + 2'd1;
        end
        if (walk_drop) beat_drops = beat_drops + 1'b1;
        walk_open = 1'b1;
        walk_from_base = 1'b0;
        walk_first = walk_index;
        beat_sop[s] = ~walk_drop;
      end

      // Keep or drop the segments of the frame
      if (walk_open) begin
        beat_keep[s]    = ~walk_drop;
        beat_dropped[s] = walk_drop;
        if (tx_eop[s]) begin
          // Line segments: the FCS spills into a new segment when fewer than
          // four bytes are left, and a padded frame stays within one unit
          if (walk_from_base) begin
            walk_segs = {1'b0, frame_segs_q} + {{(SEGCNT_W + 1 - INDEX_W) {1'b0}}, walk_index} +
                {{SEGCNT_W{1'b0}}, 1'b1};
          end else begin
            walk_segs = {{(SEGCNT_W + 1 - INDEX_W) {1'b0}}, walk_index - walk_first} +
                {{SEGCNT_W{1'b0}}, 1'b1};
          end
          walk_line_segs = walk_segs +
              {{SEGCNT_W{1'b0}}, (tx_empty[EMPTY_W*s+:EMPTY_W] < BD_CBF_FCS_BYTES)};
          walk_units_wide = (walk_line_segs + UNIT_ROUND) >> BD_CBF_UNIT_SEGS_LOG2;
          walk_units = (walk_units_wide > {{(SEGCNT_W + 1 - UNITS_W) {1'b0}}, BD_CBF_FRAME_UNITS}) ?
              BD_CBF_FRAME_UNITS :
              walk_units_wide[UNITS_W-1:0];
          if (walk_charged & ~beat_ends[1]) begin
            beat_end_valid[beat_ends[0]] = 1'b1;
            beat_end_class[CLASS_W*beat_ends[0]+:CLASS_W] = walk_class;
            beat_end_refund[UNITS_W*beat_ends[0]+:UNITS_W] = BD_CBF_FRAME_UNITS - walk_units;
          end
          if (walk_charged) beat_ends = beat_ends + 2'd1;
          walk_open    = 1'b0;
          walk_drop    = 1'b0;
          walk_charged = 1'b0;
        end
      end
    end

    // Segments of the frame still open after the beat
    if (walk_from_base) begin
      walk_segs = {1'b0, frame_segs_q} + SEGS[SEGCNT_W:0];
      walk_segs_next = walk_segs[SEGCNT_W] ? SEGCNT_MAX : walk_segs[SEGCNT_W-1:0];
    end else begin
      walk_segs_next = SEGS[SEGCNT_W-1:0] - {{(SEGCNT_W - INDEX_W) {1'b0}}, walk_first};
    end
  end

  // Units charged by the starts of the beat taken
  reg [HELD_W-1:0] charge_units[0:CLASSES-1];
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      case (accept ? beat_charges[2*c+:2] : 2'd0)
        2'd1: charge_units[c] = ONE_FRAME;
        2'd2: charge_units[c] = TWO_FRAMES;
        default: charge_units[c] = {HELD_W{1'b0}};
      endcase
    end
  end

  // Take the last count of each class from the messages of a cycle
  reg [CLASSES-1:0] msg_update;
  reg [  CNT_W-1:0] msg_count  [0:CLASSES-1];
  reg [CLASS_W-1:0] msg_class;
  always @(*) begin
    msg_update = {CLASSES{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) msg_count[c] = {CNT_W{1'b0}};
    for (i = 0; i < MSG_WORDS; i = i + 1) begin
      msg_class = bd_mrx_msg[MSG_W*i+MSG_CLASS+:CLASS_W];
      if (bd_mrx_msg_valid[i] & bd_llr_tx_session_up &
          (bd_mrx_msg[MSG_W*i+MSG_KIND+:4] == BD_MSG_ACK_CREDIT)) begin
        msg_update[msg_class] = 1'b1;
        msg_count[msg_class]  = bd_mrx_msg[MSG_W*i+MSG_COUNT+:CNT_W];
      end
    end
  end

  // Sum the refunds of the frames that ended, per class
  reg [UNITS_W-1:0] refund_s1[0:CLASSES-1];
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      refund_s1[c] = {UNITS_W{1'b0}};
      for (e = 0; e < ENDS; e = e + 1) begin
        if (end_valid_s1[e] & (end_class_s1[CLASS_W*e+:CLASS_W] == c[CLASS_W-1:0])) begin
          refund_s1[c] = refund_s1[c] + end_refund_s1[UNITS_W*e+:UNITS_W];
        end
      end
    end
  end

  // Balance changes of released counts and buffer size. Differences are taken
  // mod 2^16 and sign-extended, so a count that restarts after INIT is
  // followed exactly.
  reg [CNT_W-1:0] released_next[0:CLASSES-1];
  reg [CNT_W-1:0] buf_wide_next[0:CLASSES-1];
  reg [CNT_W-1:0] release_delta;
  reg [CNT_W-1:0] buf_delta;
  reg [HELD_W-1:0] adjust_next[0:CLASSES-1];
  reg [CNT_W-1:0] restart_in_flight;
  reg [HELD_W-1:0] restart_held[0:CLASSES-1];
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      released_next[c] = update_valid_s1[c] ? update_count_s1[c] : released_q[c];
      buf_wide_next[c] = {{(CNT_W - BUF_W) {1'b0}}, cfg_cbf_tx_buf[BUF_W*c+:BUF_W]};
      release_delta = released_next[c] - released_q[c];
      buf_delta = buf_wide_next[c] - {{(CNT_W - BUF_W) {1'b0}}, buf_q[c]};
      adjust_next[c] = {{(HELD_W - CNT_W) {release_delta[CNT_W-1]}}, release_delta} +
          {{(HELD_W - CNT_W) {buf_delta[CNT_W-1]}}, buf_delta} +
          {{(HELD_W - UNITS_W) {1'b0}}, refund_s1[c]};
      restart_in_flight = {CNT_W{1'b0}} - released_next[c];
      restart_held[c] = {{(HELD_W - CNT_W) {1'b0}}, buf_wide_next[c]} -
          {{(HELD_W - CNT_W) {restart_in_flight[CNT_W-1]}}, restart_in_flight};
    end
  end

  // Credit flag for the next cycle. A client that builds each beat from the
  // flag of the cycle before can still start frames in the beat of the next
  // cycle: the held beat with its own starts, or a new beat with two starts of
  // every class whose flag is high now. The flag is raised only if two more
  // starts fit after those.
  reg [ HELD_W-1:0] held_ahead;
  reg [ HELD_W-1:0] pending_units;
  reg [ HELD_W-1:0] ok_level;
  reg [CLASSES-1:0] ok_next;
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      held_ahead = held_q[c] + adjust_s2[c];
      if (tx_valid & ~bd_llr_tx_ready) begin
        case (beat_starts[2*c+:2])
          2'd0: pending_units = {HELD_W{1'b0}};
          2'd1: pending_units = ONE_FRAME;
          default: pending_units = TWO_FRAMES;
        endcase
      end else begin
        pending_units = tx_credit_ok[c] ? TWO_FRAMES : {HELD_W{1'b0}};
      end
      ok_level = TWO_FRAMES + charge_units[c] + pending_units;
      ok_next[c] = ~cfg_credit_en |
          (~bd_llr_tx_init_done & (class_open_q[c] | open_s2[c]) &
           ~held_ahead[HELD_W-1] & (held_ahead >= ok_level));
    end
  end

  // Per-class accounts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        charged_q[c]       <= {CNT_W{1'b0}};
        released_q[c]      <= {CNT_W{1'b0}};
        buf_q[c]           <= {BUF_W{1'b0}};
        held_q[c]          <= {HELD_W{1'b0}};
        update_count_s1[c] <= {CNT_W{1'b0}};
        adjust_s2[c]       <= {HELD_W{1'b0}};
        refund_s2[c]       <= {UNITS_W{1'b0}};
      end
      class_open_q    <= {CLASSES{1'b0}};
      update_valid_s1 <= {CLASSES{1'b0}};
      open_s2         <= {CLASSES{1'b0}};
      tx_credit_ok    <= {CLASSES{1'b0}};
    end else begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        released_q[c] <= released_next[c];
        buf_q[c]      <= cfg_cbf_tx_buf[BUF_W*c+:BUF_W];
        if (msg_update[c]) update_count_s1[c] <= msg_count[c];
      end
      tx_credit_ok <= ok_next;

      if (bd_llr_tx_init_done) begin
        // Restart the charged counts and gate every class until its first count
        for (c = 0; c < CLASSES; c = c + 1) begin
          charged_q[c] <= {CNT_W{1'b0}};
          held_q[c]    <= restart_held[c];
          adjust_s2[c] <= {HELD_W{1'b0}};
          refund_s2[c] <= {UNITS_W{1'b0}};
        end
        class_open_q    <= {CLASSES{1'b0}};
        update_valid_s1 <= {CLASSES{1'b0}};
        open_s2         <= {CLASSES{1'b0}};
      end else begin
        for (c = 0; c < CLASSES; c = c + 1) begin
          charged_q[c] <= charged_q[c] + charge_units[c][CNT_W-1:0] -
              {{(CNT_W - UNITS_W) {1'b0}}, refund_s2[c]};
          held_q[c] <= held_q[c] + adjust_s2[c] - charge_units[c];
          adjust_s2[c] <= adjust_next[c];
          refund_s2[c] <= refund_s1[c];
        end
        class_open_q    <= class_open_q | open_s2;
        update_valid_s1 <= msg_update;
        open_s2         <= update_valid_s1;
      end
    end
  end

  // Frame state and ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q    <= 1'b0;
      frame_drop_q    <= 1'b0;
      frame_charged_q <= 1'b0;
      frame_class_q   <= {CLASS_W{1'b0}};
      frame_segs_q    <= {SEGCNT_W{1'b0}};
      end_valid_s1    <= {ENDS{1'b0}};
      end_class_s1    <= {(ENDS * CLASS_W) {1'b0}};
      end_refund_s1   <= {(ENDS * UNITS_W) {1'b0}};
      bd_cbf_ev_drop  <= {EV_W{1'b0}};
    end else begin
      if (accept) begin
        frame_open_q    <= walk_open;
        frame_drop_q    <= walk_drop;
        frame_charged_q <= walk_charged & ~bd_llr_tx_init_done;
        frame_class_q   <= walk_class;
        frame_segs_q    <= walk_segs_next;
      end else if (bd_llr_tx_init_done) begin
        frame_charged_q <= 1'b0;
      end
      end_valid_s1   <= (accept & ~bd_llr_tx_init_done) ? beat_end_valid : {ENDS{1'b0}};
      end_class_s1   <= beat_end_class;
      end_refund_s1  <= beat_end_refund;
      bd_cbf_ev_drop <= accept ? beat_drops : {EV_W{1'b0}};
    end
  end

  // Output stage, held while retry is not ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_cbf_tx_valid  <= 1'b0;
      bd_cbf_tx_sop    <= {SEGS{1'b0}};
      bd_cbf_tx_eop    <= {SEGS{1'b0}};
      bd_cbf_tx_err    <= {SEGS{1'b0}};
      bd_cbf_tx_ts_req <= {SEGS{1'b0}};
    end else if (bd_llr_tx_ready) begin
      bd_cbf_tx_valid  <= tx_valid & ((|beat_keep) | ~(|beat_dropped));
      bd_cbf_tx_sop    <= tx_valid ? beat_sop : {SEGS{1'b0}};
      bd_cbf_tx_eop    <= tx_valid ? (tx_eop & beat_keep) : {SEGS{1'b0}};
      bd_cbf_tx_err    <= tx_valid ? (tx_err & tx_eop & beat_keep) : {SEGS{1'b0}};
      bd_cbf_tx_ts_req <= tx_valid ? (tx_ts_req & beat_sop) : {SEGS{1'b0}};
    end
  end

  // Beat data needs no reset
  always @(posedge clk) begin
    if (accept) begin
      bd_cbf_tx_data   <= tx_data;
      bd_cbf_tx_empty  <= tx_empty;
      bd_cbf_tx_class  <= tx_class;
      bd_cbf_tx_ts_tag <= tx_ts_tag;
    end
  end

endmodule
