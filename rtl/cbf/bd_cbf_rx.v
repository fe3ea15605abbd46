// Credit flow control receive side

module bd_cbf_rx #(
    parameter integer CLASSES  = 8,
    parameter integer CLASS_W  = 3,
    parameter integer SEGS     = 8,
    parameter integer STATUS_W = 3,
    parameter integer CNT_W    = 16,
    parameter integer BUF_W    = 15,
    parameter integer REL_W    = 8,
    parameter integer TIME_W   = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [CLASSES*BUF_W-1:0] cfg_cbf_rx_buf,
    input  wire [       TIME_W-1:0] cfg_cbf_deadline,
    // client RX bus, watched
    input  wire                     rx_valid,
    input  wire [         SEGS-1:0] rx_sop,
    input  wire [         SEGS-1:0] rx_eop,
    input  wire [ SEGS*CLASS_W-1:0] rx_class,
    input  wire [SEGS*STATUS_W-1:0] rx_status,
    // credit release from the client
    input  wire                     cr_release_valid,
    input  wire [      CLASS_W-1:0] cr_release_class,
    input  wire [        REL_W-1:0] cr_release_units,
    input  wire [      CLASSES-1:0] cr_drained,
    // session events from retry
    input  wire                     bd_llr_cr_sent,
    input  wire [      CLASS_W-1:0] bd_llr_cr_sent_class,
    input  wire [        CNT_W-1:0] bd_llr_cr_sent_count,
    input  wire                     bd_llr_cr_sent_ahead,
    input  wire                     bd_llr_refresh,
    input  wire                     bd_llr_rx_init,
    input  wire                     bd_llr_rx_reset_mark,
    // credit candidate for retry
    output reg                      bd_cbf_cr_due,
    output reg                      bd_cbf_cr_urgent,
    output reg  [      CLASS_W-1:0] bd_cbf_cr_class,
    output reg  [        CNT_W-1:0] bd_cbf_cr_count,
    output wire                     bd_cbf_cr_ahead,
    output reg                      bd_cbf_hold_init_ack,
    output reg                      bd_cbf_ev_overflow,
    output reg                      bd_cbf_alarm_overflow
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_cbf.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEGCNT_W = BD_CBF_SEGCNT_W;
  localparam integer UNITS_W = BD_CBF_UNITS_W;
  localparam integer INDEX_W = BD_CBF_SEG_INDEX_W;
  localparam integer LAG = BD_CBF_REBASE_LAG;
  localparam integer ENDS = 2;
  localparam [SEGCNT_W-1:0] SEGCNT_MAX = {SEGCNT_W{1'b1}};
  localparam [SEGCNT_W:0] UNIT_ROUND = {
    {(SEGCNT_W + 1 - BD_CBF_UNIT_SEGS_LOG2) {1'b0}}, {BD_CBF_UNIT_SEGS_LOG2{1'b1}}
  };
  localparam [TIME_W-1:0] TIME_MAX = {TIME_W{1'b1}};

  integer                    s;
  integer                    c;
  integer                    e;
  integer                    k;

  // Per-class counts
  reg     [       CNT_W-1:0] delivered_q      [0:CLASSES-1];
  reg     [       CNT_W-1:0] released_q       [0:CLASSES-1];
  reg     [       CNT_W-1:0] sent_q           [0:CLASSES-1];
  reg     [      TIME_W-1:0] age_q            [0:CLASSES-1];
  reg     [     CLASSES-1:0] changed_q;
  reg     [     CLASSES-1:0] refresh_q;
  reg     [     CLASSES-1:0] force_q;
  reg     [     CLASSES-1:0] urgent_q;
  reg     [     CLASSES-1:0] low_q;
  reg     [     CLASSES-1:0] capable_q;
  reg     [     CLASSES-1:0] over_q;
  reg     [     CLASS_W-1:0] pointer_q;
  reg     [     CLASS_W-1:0] low_pointer_q;
  reg     [     CLASS_W-1:0] last_q;
  reg                        ahead_q;

  // Frame end and release pipeline
  reg     [        ENDS-1:0] end_valid_s1;
  reg     [ENDS*CLASS_W-1:0] end_class_s1;
  reg     [ENDS*UNITS_W-1:0] end_units_s1;
  reg                        release_valid_s1;
  reg     [     CLASS_W-1:0] release_class_s1;
  reg     [       REL_W-1:0] release_units_s1;
  reg     [         LAG-1:0] init_delay_q;

  // Core reset drain
  reg                        mark_seen_q;
  reg     [     CLASSES-1:0] drained_seen_q;

  // Frame in progress on the client bus
  reg                        frame_open_q;
  reg     [     CLASS_W-1:0] frame_class_q;
  reg     [    SEGCNT_W-1:0] frame_segs_q;

  // Walk the beat and collect up to two counted frame ends. An end without a
  // frame open, such as the end mark after a core reset, is not counted.
  reg                        walk_open;
  reg                        walk_from_base;
  reg     [     CLASS_W-1:0] walk_class;
  reg     [     INDEX_W-1:0] walk_first;
  reg     [     INDEX_W-1:0] walk_index;
  reg     [      SEGCNT_W:0] walk_segs;
  // A frame is counted to at most 1,023 segments, so its units fit the low bits
  // verilator lint_off UNUSEDSIGNAL
  reg     [      SEGCNT_W:0] walk_units_wide;
  // verilator lint_on UNUSEDSIGNAL
  reg     [    SEGCNT_W-1:0] walk_segs_next;
  reg     [        ENDS-1:0] beat_end_valid;
  reg     [ENDS*CLASS_W-1:0] beat_end_class;
  reg     [ENDS*UNITS_W-1:0] beat_end_units;
  reg     [             1:0] beat_ends;
  always @(*) begin
    walk_open       = frame_open_q;
    walk_from_base  = frame_open_q;
    walk_class      = frame_class_q;
    walk_first      = {INDEX_W{1'b0}};
    walk_index      = {INDEX_W{1'b0}};
    walk_segs       = {(SEGCNT_W + 1) {1'b0}};
    walk_units_wide = {(SEGCNT_W + 1) {1'b0}};
    beat_end_valid  = {ENDS{1'b0}};
    beat_end_class  = {(ENDS * CLASS_W) {1'b0}};
    beat_end_units  = {(ENDS * UNITS_W) {1'b0}};
    beat_ends       = 2'd0;
    for (s = 0; s < SEGS; s = s + 1) begin
      walk_index = s[INDEX_W-1:0];
      if (rx_sop[s] & ~walk_open) begin
        walk_open = 1'b1;
        walk_from_base = 1'b0;
        walk_first = walk_index;
        walk_class = rx_class[CLASS_W*s+:CLASS_W];
      end
      if (walk_open & rx_eop[s]) begin
        // Every segment but the last is full, so the units are the segments
        // rounded up to whole units
        if (walk_from_base) begin
          walk_segs = {1'b0, frame_segs_q} + {{(SEGCNT_W + 1 - INDEX_W) {1'b0}}, walk_index} +
              {{SEGCNT_W{1'b0}}, 1'b1};
        end else begin
          walk_segs = {{(SEGCNT_W + 1 - INDEX_W) {1'b0}}, walk_index - walk_first} +
              {{SEGCNT_W{1'b0}}, 1'b1};
        end
        walk_units_wide = (walk_segs + UNIT_ROUND) >> BD_CBF_UNIT_SEGS_LOG2;
        if ((rx_status[STATUS_W*s+:STATUS_W] != BD_ST_RETRY) & ~beat_ends[1]) begin
          beat_end_valid[beat_ends[0]] = 1'b1;
          beat_end_class[CLASS_W*beat_ends[0]+:CLASS_W] = walk_class;
          beat_end_units[UNITS_W*beat_ends[0]+:UNITS_W] = walk_units_wide[UNITS_W-1:0];
          beat_ends = beat_ends + 2'd1;
        end
        walk_open = 1'b0;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q     <= 1'b0;
      frame_class_q    <= {CLASS_W{1'b0}};
      frame_segs_q     <= {SEGCNT_W{1'b0}};
      end_valid_s1     <= {ENDS{1'b0}};
      end_class_s1     <= {(ENDS * CLASS_W) {1'b0}};
      end_units_s1     <= {(ENDS * UNITS_W) {1'b0}};
      release_valid_s1 <= 1'b0;
      release_class_s1 <= {CLASS_W{1'b0}};
      release_units_s1 <= {REL_W{1'b0}};
    end else begin
      if (rx_valid) begin
        frame_open_q  <= walk_open;
        frame_class_q <= walk_class;
        frame_segs_q  <= walk_segs_next;
      end
      end_valid_s1     <= rx_valid ? beat_end_valid : {ENDS{1'b0}};
      end_class_s1     <= beat_end_class;
      end_units_s1     <= beat_end_units;
      release_valid_s1 <= cr_release_valid & drained_seen_q[cr_release_class];
      release_class_s1 <= cr_release_class;
      release_units_s1 <= cr_release_units;
    end
  end

  // Sample the drained inputs after the end mark that follows a core reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_seen_q    <= 1'b0;
      drained_seen_q <= {CLASSES{1'b0}};
    end else begin
      if (bd_llr_rx_reset_mark) mark_seen_q <= 1'b1;
      if (mark_seen_q) drained_seen_q <= drained_seen_q | cr_drained;
    end
  end

  // Count delivered and released units. The rebase waits until the frame ends
  // that retry can still present after INIT have been counted.
  wire rebase = init_delay_q[LAG-1];
  reg [UNITS_W-1:0] added;
  reg [CNT_W-1:0] delivered_sum[0:CLASSES-1];
  reg [CNT_W-1:0] released_sum[0:CLASSES-1];
  reg [CNT_W-1:0] delivered_next[0:CLASSES-1];
  reg [CNT_W-1:0] released_next[0:CLASSES-1];
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      added = {UNITS_W{1'b0}};
      for (e = 0; e < ENDS; e = e + 1) begin
        if (end_valid_s1[e] & (end_class_s1[CLASS_W*e+:CLASS_W] == c[CLASS_W-1:0])) begin
          added = added + end_units_s1[UNITS_W*e+:UNITS_W];
        end
      end
      delivered_sum[c] = delivered_q[c] + {{(CNT_W - UNITS_W) {1'b0}}, added};
      released_sum[c]  = released_q[c];
      if (release_valid_s1 & (release_class_s1 == c[CLASS_W-1:0])) begin
        released_sum[c] = released_q[c] + {{(CNT_W - REL_W) {1'b0}}, release_units_s1};
      end
      if (rebase) begin
        delivered_next[c] = {CNT_W{1'b0}};
        released_next[c]  = released_sum[c] - delivered_sum[c];
      end else begin
        delivered_next[c] = delivered_sum[c];
        released_next[c]  = released_sum[c];
      end
    end
  end

  // Pick the candidate: the next offered class in turn, or the next class in
  // turn when nothing is offered. A refresh round offers every class once, as
  // if its count had changed, so a quiet class is repeated in turn with the
  // classes that keep changing.
  reg  [CLASS_W-1:0] pick_changed;
  wire [CLASSES-1:0] held_back = {CLASSES{bd_cbf_hold_init_ack}} & force_q;
  wire [CLASSES-1:0] offered = (changed_q | refresh_q) & ~held_back;
  // The class sent last is left out of the low pick, so a low class whose
  // count keeps changing is not sent twice in a row
  reg  [CLASSES-1:0] offered_low;
  always @(*) begin
    offered_low = offered & low_q;
    offered_low[last_q] = 1'b0;
  end

  // First request in turn: at or after the pointer, else from class 0
  function automatic [CLASSES-1:0] first_in_turn;
    input [CLASSES-1:0] request;
    input [CLASSES-1:0] from_pointer;
    reg [CLASSES-1:0] pool;
    reg seen;
    integer i;
    begin
      pool = ((request & from_pointer) != {CLASSES{1'b0}}) ? (request & from_pointer) : request;
      seen = 1'b0;
      for (i = 0; i < CLASSES; i = i + 1) begin
        first_in_turn[i] = pool[i] & ~seen;
        seen = seen | pool[i];
      end
    end
  endfunction

  // Grant one class as a one-hot mask. The count is then an AND-OR of the
  // registers instead of a select by the encoded class, which keeps the path to
  // bd_cbf_cr_count within the output budget.
  // A low class goes ahead of its turn only when the hand-over before was in
  // turn, so every offered class is reached within eight hand-overs in turn
  // however many classes stay low. The low classes keep a turn of their own.
  wire [CLASSES-1:0] turn = {{(CLASSES - 1) {1'b0}}, 1'b1} << pointer_q;
  wire [CLASSES-1:0] from_pointer = {CLASSES{1'b1}} << pointer_q;
  wire [CLASSES-1:0] from_low_pointer = {CLASSES{1'b1}} << low_pointer_q;
  wire any_changed = |offered;
  wire any_low = |offered_low;
  wire [CLASSES-1:0] grant_changed = first_in_turn(offered, from_pointer);
  wire [CLASSES-1:0] grant_low = first_in_turn(offered_low, from_low_pointer);
  wire [CLASSES-1:0] grant = (ahead_q & any_low) ? grant_low : (any_changed ? grant_changed : turn);

  // Tell the turn apart off the count path: the two picks name the same
  // class when the low class is also next in turn
  assign bd_cbf_cr_ahead = ahead_q & any_low & (grant_low != grant_changed);

  always @(*) begin
    pick_changed    = {CLASS_W{1'b0}};
    bd_cbf_cr_count = {CNT_W{1'b0}};
    for (k = 0; k < CLASSES; k = k + 1) begin
      pick_changed    = pick_changed | ({CLASS_W{grant[k]}} & k[CLASS_W-1:0]);
      bd_cbf_cr_count = bd_cbf_cr_count | ({CNT_W{grant[k]}} & released_q[k]);
    end
    bd_cbf_cr_class  = pick_changed;
    bd_cbf_cr_due    = any_changed;
    bd_cbf_cr_urgent = any_changed & (|(grant & urgent_q));
  end

  // Register the buffer sizes and the deadline, because the compares with them
  // take most of a cycle
  reg [CLASSES*BUF_W-1:0] rx_buf_q;
  reg [       TIME_W-1:0] deadline_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_buf_q   <= {(CLASSES * BUF_W) {1'b0}};
      deadline_q <= {TIME_W{1'b0}};
    end else begin
      rx_buf_q   <= cfg_cbf_rx_buf;
      deadline_q <= cfg_cbf_deadline;
    end
  end

  // Next state of the candidate flags. The retry unit reports a count it
  // handed over a cycle late, with its class and value, because its offer is
  // registered and the candidate may have moved meanwhile. A count forced by a
  // rebase is offered only once INIT_ACK is no longer held, because the
  // partner ignores counts until then.
  wire drain_hold = ~(&drained_seen_q);
  wire hold_next = drain_hold | bd_llr_rx_init | (|init_delay_q);
  reg [CLASSES-1:0] sent_now;
  reg [CNT_W-1:0] sent_next[0:CLASSES-1];
  reg [CLASSES-1:0] force_next;
  reg [CLASSES-1:0] changed_next;
  reg [CLASSES-1:0] refresh_next;
  reg [TIME_W-1:0] age_next[0:CLASSES-1];
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      sent_now[c] = bd_llr_cr_sent & (bd_llr_cr_sent_class == c[CLASS_W-1:0]);
      sent_next[c] = sent_now[c] ? bd_llr_cr_sent_count : sent_q[c];
      force_next[c] = rebase | (force_q[c] & ~(sent_now[c] & ~bd_cbf_hold_init_ack));
      changed_next[c] = force_next[c] | (released_next[c] != sent_next[c]);
      refresh_next[c] = bd_llr_refresh | (refresh_q[c] & ~sent_now[c]);
      if (changed_next[c] & changed_q[c] & ~sent_now[c]) begin
        age_next[c] = (age_q[c] == TIME_MAX) ? TIME_MAX : age_q[c] + 1'b1;
      end else begin
        age_next[c] = {TIME_W{1'b0}};
      end
    end
  end

  // Urgency for a class that is sent now and for one that is not. Both are
  // worked out ahead of bd_llr_cr_sent, which arrives late in the cycle and
  // picks one at the last gate.
  reg [CLASSES-1:0] urgent_if_sent;
  reg [CLASSES-1:0] urgent_if_idle;
  reg [CLASSES-1:0] urgent_on_send;
  reg               idle_changed;
  reg [ TIME_W-1:0] idle_age;
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      urgent_if_sent[c] = (rebase | (force_q[c] & bd_cbf_hold_init_ack) |
          (released_next[c] != bd_llr_cr_sent_count)) & low_q[c] & capable_q[c] &
          (deadline_q == {TIME_W{1'b0}});
      idle_changed = rebase | force_q[c] | (released_next[c] != sent_q[c]);
      if (idle_changed & changed_q[c]) begin
        idle_age = (age_q[c] == TIME_MAX) ? TIME_MAX : age_q[c] + 1'b1;
      end else begin
        idle_age = {TIME_W{1'b0}};
      end
      urgent_if_idle[c] = idle_changed & low_q[c] & capable_q[c] & (idle_age >= deadline_q);
      urgent_on_send[c] = (bd_llr_cr_sent_class == c[CLASS_W-1:0]) ? urgent_if_sent[c] :
          urgent_if_idle[c];
    end
  end

  // Occupancy against the buffer
  reg [  CNT_W-1:0] occupancy;
  reg [CLASSES-1:0] over_now;
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      occupancy   = delivered_q[c] - released_q[c];
      over_now[c] = ~occupancy[CNT_W-1] & (occupancy[CNT_W-2:0] > rx_buf_q[BUF_W*c+:BUF_W]);
    end
  end

  // Mark a class low when the most credit the partner can hold, the buffer less
  // the units delivered and not yet sent, is under what its gate needs for full
  // rate. The flag lags the counts by a cycle, which the deadline covers. A
  // class whose whole buffer is under that mark never runs at full rate, so a
  // forced slot gains it nothing and its count is never made urgent.
  reg [  CNT_W-1:0] unsent;
  reg [  CNT_W-1:0] unsent_floor;
  reg [CLASSES-1:0] low_now;
  reg [CLASSES-1:0] capable_now;
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      capable_now[c] = {1'b0, rx_buf_q[BUF_W*c+:BUF_W]} >= BD_CBF_LOW_UNITS;
      unsent = delivered_q[c] - sent_q[c];
      unsent_floor = {1'b0, unsent[CNT_W-2:0]} + BD_CBF_LOW_UNITS;
      low_now[c] = unsent[CNT_W-1] | (unsent_floor > {1'b0, rx_buf_q[BUF_W*c+:BUF_W]});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        delivered_q[c] <= {CNT_W{1'b0}};
        released_q[c]  <= {CNT_W{1'b0}};
        sent_q[c]      <= {CNT_W{1'b0}};
        age_q[c]       <= {TIME_W{1'b0}};
      end
      changed_q             <= {CLASSES{1'b0}};
      refresh_q             <= {CLASSES{1'b0}};
      force_q               <= {CLASSES{1'b0}};
      urgent_q              <= {CLASSES{1'b0}};
      low_q                 <= {CLASSES{1'b0}};
      capable_q             <= {CLASSES{1'b0}};
      over_q                <= {CLASSES{1'b0}};
      pointer_q             <= {CLASS_W{1'b0}};
      low_pointer_q         <= {CLASS_W{1'b0}};
      last_q                <= {CLASS_W{1'b1}};
      ahead_q               <= 1'b0;
      init_delay_q          <= {LAG{1'b0}};
      bd_cbf_hold_init_ack  <= 1'b1;
      bd_cbf_ev_overflow    <= 1'b0;
      bd_cbf_alarm_overflow <= 1'b0;
    end else begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        delivered_q[c] <= delivered_next[c];
        released_q[c]  <= released_next[c];
        sent_q[c]      <= sent_next[c];
        age_q[c]       <= age_next[c];
        urgent_q[c]    <= bd_llr_cr_sent ? urgent_on_send[c] : urgent_if_idle[c];
      end
      changed_q <= changed_next;
      refresh_q <= refresh_next;
      force_q   <= force_next;
      low_q     <= low_now;
      capable_q <= capable_now;

      // Advance the turn that the hand-over took
      if (bd_llr_cr_sent) begin
        last_q  <= bd_llr_cr_sent_class;
        ahead_q <= ~bd_llr_cr_sent_ahead;
        if (bd_llr_cr_sent_ahead) low_pointer_q <= bd_llr_cr_sent_class + 1'b1;
        else pointer_q <= bd_llr_cr_sent_class + 1'b1;
      end

      init_delay_q          <= {init_delay_q[LAG-2:0], bd_llr_rx_init};
      bd_cbf_hold_init_ack  <= hold_next;
      over_q                <= over_now;
      bd_cbf_ev_overflow    <= |(over_now & ~over_q);
      bd_cbf_alarm_overflow <= |over_now;
    end
  end

endmodule
