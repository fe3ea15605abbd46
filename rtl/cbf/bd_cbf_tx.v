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
    input  wire                       cfg_retry_en,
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
    output wire                       bd_cbf_tx_valid,
    input  wire                       bd_llr_tx_ready,
    output wire [     SEGS*SEG_W-1:0] bd_cbf_tx_data,
    output wire [           SEGS-1:0] bd_cbf_tx_sop,
    output wire [           SEGS-1:0] bd_cbf_tx_eop,
    output wire [           SEGS-1:0] bd_cbf_tx_err,
    output wire [   SEGS*EMPTY_W-1:0] bd_cbf_tx_empty,
    output wire [   SEGS*CLASS_W-1:0] bd_cbf_tx_class,
    output wire [           SEGS-1:0] bd_cbf_tx_ts_req,
    output wire [     SEGS*TAG_W-1:0] bd_cbf_tx_ts_tag,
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
  localparam integer ENDS = 2;
  localparam integer FRAMES_MAX = 4;
  localparam integer OK_LEVELS = 5;
  localparam integer COUNT_W = 2;
  localparam integer OK_W = 3;
  localparam [COUNT_W-1:0] COUNT_NONE = 0;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [OK_W-1:0] OK_NONE = 0;
  localparam [OK_W-1:0] OK_TWO = ENDS[OK_W-1:0];
  localparam [HELD_W-1:0] ONE_FRAME = {{(HELD_W - UNITS_W) {1'b0}}, BD_CBF_FRAME_UNITS};
  localparam [HELD_W-1:0] TWO_FRAMES = {ONE_FRAME[HELD_W-2:0], 1'b0};
  localparam [SEGCNT_W-1:0] SEGCNT_MAX = {SEGCNT_W{1'b1}};
  localparam [SEGCNT_W:0] UNIT_ROUND = {
    {(SEGCNT_W + 1 - BD_CBF_UNIT_SEGS_LOG2) {1'b0}}, {BD_CBF_UNIT_SEGS_LOG2{1'b1}}
  };
  localparam integer EXTRA_W = 2;
  localparam [EXTRA_W-1:0] EXTRA_NONE = 0;
  localparam [EXTRA_W-1:0] EXTRA_ONE = 1;
  localparam [EXTRA_W-1:0] EXTRA_TWO = 2;

  // Empty bytes above which the last segment and its FCS end within one word
  localparam [EMPTY_W-1:0] TAIL_EMPTY = 12;

  integer                       s;
  integer                       c;
  integer                       e;
  integer                       k;
  integer                       j;

  // Per-class accounts
  reg     [          CNT_W-1:0] charged_q       [0:CLASSES-1];
  reg     [          CNT_W-1:0] released_q      [0:CLASSES-1];
  reg     [          BUF_W-1:0] buf_q           [0:CLASSES-1];
  reg     [         HELD_W-1:0] held_q          [0:CLASSES-1];
  reg     [        CLASSES-1:0] class_open_q;

  // Update pipeline
  reg     [        CLASSES-1:0] update_valid_s1;
  reg     [          CNT_W-1:0] update_count_s1 [0:CLASSES-1];
  reg     [   ENDS*UNITS_W-1:0] end_refund_s1;
  reg     [         HELD_W-1:0] adjust_s2       [0:CLASSES-1];
  reg     [        UNITS_W-1:0] refund_s2       [0:CLASSES-1];
  reg     [        CLASSES-1:0] open_s2;
  reg                           held_s1;
  reg     [        CLASSES-1:0] ok_s1;
  reg     [        CLASSES-1:0] lower_ok_q;

  // Starts and ends of the beat taken last cycle
  reg                           first_valid_s1;
  reg                           second_valid_s1;
  reg     [        CLASS_W-1:0] first_class_s1;
  reg     [        CLASS_W-1:0] second_class_s1;
  reg     [        CLASS_W-1:0] carried_class_s1;
  reg                           first_charged_s1;
  reg                           second_charged_s1;
  reg                           carried_charged_s1;
  reg     [           ENDS-1:0] end_first_s1;
  reg     [           ENDS-1:0] end_second_s1;
  reg     [           ENDS-1:0] end_carried_s1;

  // Frame in progress on the client bus
  reg                           frame_open_q;
  reg                           frame_new_q;
  reg                           frame_drop_q;
  reg                           frame_charged_q;
  reg     [        CLASS_W-1:0] frame_class_q;
  reg     [       SEGCNT_W-1:0] frame_segs_q;

  // Ready passes through once out of reset, and the beat is taken into the
  // output stage. No beat is taken in the cycle of a session start, so that
  // every beat is charged in the session that sends it, and a beat held on
  // the bus since before a session start waits until the classes of its
  // starts are open again.
  reg                           running_q;
  reg                           restart_hold_q;
  reg                           restart_stall_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Only a retry session start discards a waiting beat. With retry off the
  // session start follows the link, and the MAC sends every frame taken before
  // the drop, so the beat goes on whole. The mode is registered as the retry
  // unit registers it, to match the kind of session start.
  reg retry_on_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) retry_on_q <= 1'b0;
    else retry_on_q <= cfg_retry_en;
  end
  wire retry_start_discard = bd_llr_tx_init_done & retry_on_q;

  assign tx_ready = bd_llr_tx_ready & running_q & ~bd_llr_tx_init_done & ~restart_stall_q;
  wire accept = tx_valid & tx_ready;

  // Count the starts of last cycle's beat per class: charged ones, and all of
  // them for the credit flag
  reg [CLASSES*COUNT_W-1:0] charges_s1;
  reg [CLASSES*COUNT_W-1:0] starts_s1;
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      charges_s1[COUNT_W*c+:COUNT_W] =
          {1'b0, first_charged_s1 & (first_class_s1 == c[CLASS_W-1:0])} +
          {1'b0, second_charged_s1 & (second_class_s1 == c[CLASS_W-1:0])};
      starts_s1[COUNT_W*c+:COUNT_W] =
          {1'b0, first_valid_s1 & (first_class_s1 == c[CLASS_W-1:0])} +
          {1'b0, second_valid_s1 & (second_class_s1 == c[CLASS_W-1:0])};
    end
  end

  // Take the ends of last cycle's beat from their owners
  reg [ENDS-1:0] end_valid_s1;
  reg [ENDS*CLASS_W-1:0] end_class_s1;
  always @(*) begin
    for (e = 0; e < ENDS; e = e + 1) begin
      end_valid_s1[e] = (end_second_s1[e] & second_charged_s1) |
          (end_first_s1[e] & first_charged_s1) | (end_carried_s1[e] & carried_charged_s1);
      end_class_s1[CLASS_W*e+:CLASS_W] = ({CLASS_W{end_second_s1[e]}} & second_class_s1) |
          ({CLASS_W{end_first_s1[e]}} & first_class_s1) |
          ({CLASS_W{end_carried_s1[e]}} & carried_class_s1);
    end
  end

  // Charges of the beat taken last cycle reach the balance one cycle late, so
  // the gate compares the balance with one to four frames and picks by them
  reg [HELD_W-1:0] pending_units[0:CLASSES-1];
  reg [CLASSES-1:0] held_one;
  reg [CLASSES-1:0] held_two;
  reg [HELD_W-1:0] frames_level;
  reg [FRAMES_MAX:1] held_frames;
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      for (k = 1; k <= FRAMES_MAX; k = k + 1) begin
        frames_level   = ONE_FRAME * k[HELD_W-1:0];
        held_frames[k] = ~held_q[c][HELD_W-1] & (held_q[c] >= frames_level);
      end
      case (charges_s1[COUNT_W*c+:COUNT_W])
        COUNT_NONE: begin
          pending_units[c] = {HELD_W{1'b0}};
          held_one[c] = held_frames[1];
          held_two[c] = held_frames[2];
        end
        COUNT_ONE: begin
          pending_units[c] = ONE_FRAME;
          held_one[c] = held_frames[2];
          held_two[c] = held_frames[3];
        end
        default: begin
          pending_units[c] = TWO_FRAMES;
          held_one[c] = held_frames[3];
          held_two[c] = held_frames[4];
        end
      endcase
    end
  end

  // Place every segment side by side, because a walk of the eight segments
  // does not fit behind the client bus input delay. A segment is in a frame
  // when a start at or before it, or the carried frame, has no end mark in
  // between.
  reg [  SEGS:0] open_before;
  reg [SEGS-1:0] in_frame;
  reg [SEGS-1:0] seg_start;
  reg [SEGS-1:0] seg_end;
  reg            no_end;
  always @(*) begin
    for (s = 0; s <= SEGS; s = s + 1) begin
      no_end = 1'b1;
      open_before[s] = 1'b0;
      for (j = s - 1; j >= 0; j = j - 1) begin
        open_before[s] = open_before[s] | (tx_sop[j] & ~tx_eop[j] & no_end);
        no_end = no_end & ~tx_eop[j];
      end
      open_before[s] = open_before[s] | (frame_open_q & no_end);
    end
    for (s = 0; s < SEGS; s = s + 1) begin
      in_frame[s]  = open_before[s] | tx_sop[s];
      seg_start[s] = tx_sop[s] & ~open_before[s];
      seg_end[s]   = in_frame[s] & tx_eop[s];
    end
  end

  // Find the segments up to and before each segment
  function automatic [SEGS-1:0] upto_mask;
    input integer last;
    integer m;
    begin
      for (m = 0; m < SEGS; m = m + 1) upto_mask[m] = (m <= last);
    end
  endfunction

  // Tell whether exactly one mark is set
  function automatic one_mark;
    input [SEGS-1:0] marks;
    integer m;
    begin
      one_mark = 1'b0;
      for (m = 0; m < SEGS; m = m + 1) begin
        one_mark = one_mark | (marks[m] & ~(|(marks & ~({{(SEGS - 1) {1'b0}}, 1'b1} << m))));
      end
    end
  endfunction

  // Rank the starts and the ends: first or second of the beat
  reg [SEGS-1:0] first_at;
  reg [SEGS-1:0] second_at;
  reg [SEGS-1:0] end_first_at;
  reg [SEGS-1:0] end_second_at;
  reg [SEGS-1:0] first_upto;
  reg [SEGS-1:0] second_upto;
  reg [SEGS-1:0] starts_below;
  reg [SEGS-1:0] ends_below;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      starts_below     = seg_start & upto_mask(s - 1);
      ends_below       = seg_end & upto_mask(s - 1);
      first_at[s]      = seg_start[s] & ~(|starts_below);
      second_at[s]     = seg_start[s] & one_mark(starts_below);
      end_first_at[s]  = seg_end[s] & ~(|ends_below);
      end_second_at[s] = seg_end[s] & one_mark(ends_below);
    end
    for (s = 0; s < SEGS; s = s + 1) begin
      first_upto[s]  = |(first_at & upto_mask(s));
      second_upto[s] = |(second_at & upto_mask(s));
    end
  end

  // Gate every segment as a start of one frame or of two of its class
  reg [   SEGS-1:0] gate_one;
  reg [   SEGS-1:0] gate_two;
  reg [CLASS_W-1:0] class_here;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      class_here  = tx_class[CLASS_W*s+:CLASS_W];
      gate_one[s] = class_open_q[class_here] & held_one[class_here];
      gate_two[s] = class_open_q[class_here] & held_two[class_here];
    end
  end

  // Gate the two starts. A start that is the second of its class in the beat
  // needs the balance for two frames, so a second start is gated once for each
  // earlier segment that the first start can take.
  reg               same_class;
  reg               first_valid;
  reg               second_valid;
  reg               first_gate;
  reg               second_gate;
  reg [CLASS_W-1:0] first_class;
  reg [CLASS_W-1:0] second_class;
  reg [   SEGS-1:0] second_pair_ok;
  always @(*) begin
    first_valid  = |first_at;
    second_valid = |second_at;
    first_gate   = |(first_at & gate_one);
    first_class  = {CLASS_W{1'b0}};
    second_class = {CLASS_W{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      first_class = first_class | ({CLASS_W{first_at[s]}} & tx_class[CLASS_W*s+:CLASS_W]);
      second_class = second_class | ({CLASS_W{second_at[s]}} & tx_class[CLASS_W*s+:CLASS_W]);
      second_pair_ok[s] = 1'b0;
      for (j = 0; j < s; j = j + 1) begin
        same_class = tx_class[CLASS_W*j+:CLASS_W] == tx_class[CLASS_W*s+:CLASS_W];
        second_pair_ok[s] = second_pair_ok[s] |
            (first_at[j] & ((same_class & gate_one[j]) ? gate_two[s] : gate_one[s]));
      end
    end
    second_gate = |(second_at & second_pair_ok);
  end
  wire first_drop = cfg_credit_en & first_valid & ~first_gate;
  wire second_drop = cfg_credit_en & second_valid & ~second_gate;

  // Charge every start that is kept, with credit on or off, because the
  // receiver counts and releases in every mode. The counts then stay in step
  // when CREDIT_EN is set on a running link.
  wire first_charged = first_valid & ~first_drop;
  wire second_charged = second_valid & ~second_drop;

  // Hold a beat built before a session start until the classes of its starts
  // open. Its starts were promised under the old session, and the new one
  // knows the credit only from its first count.
  // The class of every segment is looked up before the starts are ranked, to keep
  // the client inputs off a lookup behind the ranking.
  wire [CLASSES-1:0] open_next = {CLASSES{~bd_llr_tx_init_done}} & (class_open_q | open_s2);
  reg [SEGS-1:0] seg_closed;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) seg_closed[s] = ~open_next[tx_class[CLASS_W*s+:CLASS_W]];
  end
  wire restart_hold = cfg_credit_en & tx_valid & ~tx_ready & (bd_llr_tx_init_done | restart_hold_q);
  wire restart_stall = restart_hold & (|((first_at | second_at) & seg_closed));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_hold_q  <= 1'b0;
      restart_stall_q <= 1'b0;
    end else begin
      restart_hold_q  <= restart_hold;
      restart_stall_q <= restart_stall;
    end
  end

  // Keep the starts that pass their gate. A first or second start is decided
  // from its own gate, which is ready before the gate of the whole beat. A
  // further start follows the second one.
  reg [SEGS-1:0] start_keep;
  reg [SEGS-1:0] start_late;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      start_keep[s] = (first_at[s] & ~(cfg_credit_en & ~gate_one[s])) |
          (second_at[s] & ~(cfg_credit_en & ~second_pair_ok[s]));
      start_late[s] = seg_start[s] & ~first_at[s] & ~second_at[s];
    end
  end

  // Keep the beat when the carried frame or a start passes its gate, or when
  // it holds no frame. This is taken from the start ranks and the segment
  // gates, so that it does not wait for the drop flags.
  wire beat_kept = (~frame_open_q & ~first_valid) | (frame_open_q & ~frame_drop_q) |
      (~cfg_credit_en & first_valid) | (|(first_at & gate_one)) | (|(second_at & second_pair_ok));
  wire [EV_W-1:0] beat_drops = {1'b0, first_drop} + {1'b0, second_drop};

  // Refund of a frame that ends after a number of segments less one, with the
  // segments that its FCS adds on the line (0 to 2). A padded frame stays
  // within one unit.
  function automatic [UNITS_W-1:0] refund_of;
    input [SEGCNT_W:0] segs;
    input [EXTRA_W-1:0] extra;
    reg [ SEGCNT_W:0] line_segs;
    reg [ SEGCNT_W:0] units_wide;
    reg [UNITS_W-1:0] used_units;
    begin
      line_segs  = segs + {{(SEGCNT_W + 1 - EXTRA_W) {1'b0}}, extra};
      units_wide = (line_segs + UNIT_ROUND) >> BD_CBF_UNIT_SEGS_LOG2;
      if (units_wide == {(SEGCNT_W + 1) {1'b0}}) used_units = {{(UNITS_W - 1) {1'b0}}, 1'b1};
      else if (units_wide >= {{(SEGCNT_W + 1 - UNITS_W) {1'b0}}, BD_CBF_FRAME_UNITS})
        used_units = BD_CBF_FRAME_UNITS;
      else used_units = units_wide[UNITS_W-1:0];
      refund_of = BD_CBF_FRAME_UNITS - used_units;
    end
  endfunction

  // Line segments that an end adds. The FCS spills into a new segment when
  // fewer than four bytes are left. A frame marked bad ends with an ERROR word,
  // which drops the last L mod 8 bytes, so a line segment that holds only
  // those bytes is not counted by the receiver.
  reg [SEGS*EXTRA_W-1:0] seg_extra;
  reg                    seg_spill;
  reg                    seg_tail;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      seg_spill = tx_empty[EMPTY_W*s+:EMPTY_W] < BD_CBF_FCS_BYTES;
      seg_tail  = tx_empty[EMPTY_W*s+:EMPTY_W] > TAIL_EMPTY;
      if (seg_spill & ~tx_err[s]) seg_extra[EXTRA_W*s+:EXTRA_W] = EXTRA_TWO;
      else if (seg_tail & tx_err[s]) seg_extra[EXTRA_W*s+:EXTRA_W] = EXTRA_NONE;
      else seg_extra[EXTRA_W*s+:EXTRA_W] = EXTRA_ONE;
    end
  end

  // Refund of the frame that would end in every segment. The refunds of frames
  // that start in the beat are constants, and those of the carried frame come
  // from registers.
  reg [SEGS*UNITS_W-1:0] seg_refund;
  reg [      SEGCNT_W:0] carried_segs;
  reg [     EXTRA_W-1:0] extra_here;
  reg                    owner;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      extra_here   = seg_extra[EXTRA_W*s+:EXTRA_W];
      carried_segs = {1'b0, frame_segs_q} + s[SEGCNT_W:0];
      if (first_upto[s]) seg_refund[UNITS_W*s+:UNITS_W] = {UNITS_W{1'b0}};
      else if (extra_here == EXTRA_TWO)
        seg_refund[UNITS_W*s+:UNITS_W] = refund_of(carried_segs, EXTRA_TWO);
      else if (extra_here == EXTRA_NONE)
        seg_refund[UNITS_W*s+:UNITS_W] = refund_of(carried_segs, EXTRA_NONE);
      else seg_refund[UNITS_W*s+:UNITS_W] = refund_of(carried_segs, EXTRA_ONE);
      for (j = 0; j <= s; j = j + 1) begin
        owner = second_at[j] | (first_at[j] & ~second_upto[s]);
        seg_refund[UNITS_W*s+:UNITS_W] = seg_refund[UNITS_W*s+:UNITS_W] |
            ({UNITS_W{owner}} & refund_of(s[SEGCNT_W:0] - j[SEGCNT_W:0], extra_here));
      end
    end
  end

  // Pick the first two ends of the beat and the frame that owns each: the
  // second start, the first start or the carried frame. The class and charge
  // of an end are taken from its owner behind the register, because the gates
  // of the starts settle too late to be routed through the ends in front of it.
  reg [ENDS-1:0] beat_end_first;
  reg [ENDS-1:0] beat_end_second;
  reg [ENDS-1:0] beat_end_carried;
  reg [ENDS*UNITS_W-1:0] beat_end_refund;
  always @(*) begin
    beat_end_first   = {ENDS{1'b0}};
    beat_end_second  = {ENDS{1'b0}};
    beat_end_carried = {ENDS{1'b0}};
    beat_end_refund  = {(ENDS * UNITS_W) {1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      beat_end_second = beat_end_second |
          ({end_second_at[s], end_first_at[s]} & {ENDS{second_upto[s]}});
      beat_end_first = beat_end_first |
          ({end_second_at[s], end_first_at[s]} & {ENDS{first_upto[s] & ~second_upto[s]}});
      beat_end_carried = beat_end_carried |
          ({end_second_at[s], end_first_at[s]} & {ENDS{~first_upto[s]}});
      beat_end_refund = beat_end_refund | {
        {UNITS_W{end_second_at[s]}} & seg_refund[UNITS_W*s+:UNITS_W],
        {UNITS_W{end_first_at[s]}} & seg_refund[UNITS_W*s+:UNITS_W]
      };
    end
  end

  // Frame still open after the beat
  reg frame_drop_next;
  reg frame_charged_next;
  reg [CLASS_W-1:0] frame_class_next;
  reg [SEGCNT_W:0] frame_segs_sum;
  reg [SEGCNT_W-1:0] frame_segs_next;
  reg [SEGCNT_W-1:0] first_segs_left;
  reg [SEGCNT_W-1:0] second_segs_left;
  always @(*) begin
    frame_segs_sum   = {1'b0, frame_segs_q} + SEGS[SEGCNT_W:0];
    first_segs_left  = {SEGCNT_W{1'b0}};
    second_segs_left = {SEGCNT_W{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      first_segs_left = first_segs_left |
          ({SEGCNT_W{first_at[s]}} & (SEGS[SEGCNT_W-1:0] - s[SEGCNT_W-1:0]));
      second_segs_left = second_segs_left |
          ({SEGCNT_W{second_at[s]}} & (SEGS[SEGCNT_W-1:0] - s[SEGCNT_W-1:0]));
    end
    if (second_valid) begin
      frame_drop_next = second_drop;
      frame_charged_next = second_charged;
      frame_class_next = second_class;
      frame_segs_next = second_segs_left;
    end else if (first_valid) begin
      frame_drop_next = first_drop;
      frame_charged_next = first_charged;
      frame_class_next = first_class;
      frame_segs_next = first_segs_left;
    end else begin
      frame_drop_next = frame_drop_q;
      frame_charged_next = frame_charged_q;
      frame_class_next = frame_class_q;
      frame_segs_next = frame_segs_sum[SEGCNT_W] ? SEGCNT_MAX : frame_segs_sum[SEGCNT_W-1:0];
    end
  end

  // Released counts from the partner's messages
  wire [        CLASSES-1:0] msg_update;
  wire [  CLASSES*CNT_W-1:0] msg_counts;

  bd_cbf_tx_msg #(
      .CLASSES  (CLASSES),
      .CLASS_W  (CLASS_W),
      .CNT_W    (CNT_W),
      .MSG_WORDS(MSG_WORDS),
      .MSG_W    (MSG_W)
  ) u_msg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_mrx_msg_valid    (bd_mrx_msg_valid),
      .bd_mrx_msg          (bd_mrx_msg),
      .bd_llr_tx_session_up(bd_llr_tx_session_up),
      .bd_llr_tx_init_done (bd_llr_tx_init_done),
      .msg_update          (msg_update),
      .msg_counts          (msg_counts)
  );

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
  // followed exactly. A lower buffer closes the flag at once and reaches the
  // balance only once no beat built under the old size can still be taken.
  reg [CNT_W-1:0] released_next[0:CLASSES-1];
  reg [CNT_W-1:0] buf_wide_next[0:CLASSES-1];
  reg [CNT_W-1:0] release_delta;
  reg [CNT_W-1:0] buf_step;
  reg [CNT_W-1:0] buf_delta;
  reg [CLASSES-1:0] buf_lower;
  reg [CLASSES-1:0] buf_wait;
  reg [HELD_W-1:0] adjust_next[0:CLASSES-1];
  reg [CNT_W-1:0] restart_in_flight;
  reg [HELD_W-1:0] restart_held[0:CLASSES-1];
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      released_next[c] = update_valid_s1[c] ? update_count_s1[c] : released_q[c];
      release_delta = released_next[c] - released_q[c];
      buf_step = {{(CNT_W - BUF_W) {1'b0}}, cfg_cbf_tx_buf[BUF_W*c+:BUF_W]} -
          {{(CNT_W - BUF_W) {1'b0}}, buf_q[c]};
      buf_lower[c] = buf_step[CNT_W-1];
      buf_wait[c] = cfg_credit_en & buf_lower[c] & ~lower_ok_q[c];
      buf_delta = buf_wait[c] ? {CNT_W{1'b0}} : buf_step;
      buf_wide_next[c] = {
        {(CNT_W - BUF_W) {1'b0}}, buf_wait[c] ? buf_q[c] : cfg_cbf_tx_buf[BUF_W*c+:BUF_W]
      };
      adjust_next[c] = {{(HELD_W - CNT_W) {release_delta[CNT_W-1]}}, release_delta} +
          {{(HELD_W - CNT_W) {buf_delta[CNT_W-1]}}, buf_delta} +
          {{(HELD_W - UNITS_W) {1'b0}}, refund_s1[c]};
      restart_in_flight = {CNT_W{1'b0}} - released_next[c];
      restart_held[c] = {{(HELD_W - CNT_W) {1'b0}}, buf_wide_next[c]} -
          {{(HELD_W - CNT_W) {restart_in_flight[CNT_W-1]}}, restart_in_flight};
    end
  end

  // Credit flag for the next cycle, from registers only. The beat of this
  // cycle is not known in time, so it counts as the beat held last cycle with
  // its own starts, or as two starts of every class whose flag was high last
  // cycle. The beat of the next cycle counts as two starts while the flag is
  // high now, and the flag is raised only if two more starts fit after both.
  reg [HELD_W-1:0] ok_base;
  reg [HELD_W-1:0] ok_level;
  reg [OK_LEVELS-1:0] ok_fits;
  reg [OK_W-1:0] ok_frames;
  reg [CLASSES-1:0] ok_next;
  always @(*) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      ok_base = held_q[c] + adjust_s2[c] - pending_units[c];
      for (k = 0; k < OK_LEVELS; k = k + 1) begin
        ok_level   = TWO_FRAMES + ONE_FRAME * k[HELD_W-1:0];
        ok_fits[k] = ~ok_base[HELD_W-1] & (ok_base >= ok_level);
      end
      ok_frames = (held_s1 ? {1'b0, starts_s1[COUNT_W*c+:COUNT_W]} : (ok_s1[c] ? OK_TWO : OK_NONE)) +
          (tx_credit_ok[c] ? OK_TWO : OK_NONE);
      ok_next[c] = ~cfg_credit_en | ~buf_lower[c] &
          (~bd_llr_tx_init_done & (class_open_q[c] | open_s2[c]) & ok_fits[ok_frames]);
    end
  end

  // Beat held on the bus and the flag of the last cycle. A lower buffer may
  // reach the balance once the flag was low for the beat on the bus and for
  // the next one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_s1         <= 1'b0;
      ok_s1           <= {CLASSES{1'b0}};
      lower_ok_q      <= {CLASSES{1'b0}};
      first_valid_s1  <= 1'b0;
      second_valid_s1 <= 1'b0;
      first_class_s1  <= {CLASS_W{1'b0}};
      second_class_s1 <= {CLASS_W{1'b0}};
    end else begin
      held_s1         <= tx_valid & ~tx_ready;
      ok_s1           <= tx_credit_ok;
      lower_ok_q      <= ~ok_next & ~tx_credit_ok & {CLASSES{~(tx_valid & ~tx_ready)}};
      first_valid_s1  <= first_valid;
      second_valid_s1 <= second_valid;
      first_class_s1  <= first_class;
      second_class_s1 <= second_class;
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
        buf_q[c]      <= buf_wide_next[c][BUF_W-1:0];
        if (msg_update[c]) update_count_s1[c] <= msg_counts[CNT_W*c+:CNT_W];
      end
      tx_credit_ok <= ok_next;

      if (bd_llr_tx_init_done) begin
        // Restart the charged counts and gate every class until its first
        // count. A count that arrives with INIT_ACK belongs to the new session.
        for (c = 0; c < CLASSES; c = c + 1) begin
          charged_q[c] <= {CNT_W{1'b0}};
          held_q[c]    <= restart_held[c];
          adjust_s2[c] <= {HELD_W{1'b0}};
          refund_s2[c] <= {UNITS_W{1'b0}};
        end
        class_open_q    <= {CLASSES{1'b0}};
        update_valid_s1 <= msg_update;
        open_s2         <= {CLASSES{1'b0}};
      end else begin
        for (c = 0; c < CLASSES; c = c + 1) begin
          charged_q[c] <= charged_q[c] + pending_units[c][CNT_W-1:0] -
              {{(CNT_W - UNITS_W) {1'b0}}, refund_s2[c]};
          held_q[c] <= held_q[c] + adjust_s2[c] - pending_units[c];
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
      frame_open_q       <= 1'b0;
      frame_new_q        <= 1'b0;
      frame_drop_q       <= 1'b0;
      frame_charged_q    <= 1'b0;
      frame_class_q      <= {CLASS_W{1'b0}};
      frame_segs_q       <= {SEGCNT_W{1'b0}};
      end_first_s1       <= {ENDS{1'b0}};
      end_second_s1      <= {ENDS{1'b0}};
      end_carried_s1     <= {ENDS{1'b0}};
      carried_class_s1   <= {CLASS_W{1'b0}};
      end_refund_s1      <= {(ENDS * UNITS_W) {1'b0}};
      first_charged_s1   <= 1'b0;
      second_charged_s1  <= 1'b0;
      carried_charged_s1 <= 1'b0;
      bd_cbf_ev_drop     <= {EV_W{1'b0}};
    end else begin
      if (accept) begin
        frame_open_q    <= open_before[SEGS];
        frame_new_q     <= first_valid | second_valid;
        frame_drop_q    <= frame_drop_next;
        frame_charged_q <= frame_charged_next & ~bd_llr_tx_init_done;
        frame_class_q   <= frame_class_next;
        frame_segs_q    <= frame_segs_next;
      end else if (bd_llr_tx_init_done) begin
        frame_charged_q <= 1'b0;
        // Drop the rest of a frame whose start waits for retry across the
        // session start, as that start is discarded
        if (retry_start_discard & bd_cbf_tx_valid & ~bd_llr_tx_ready & frame_new_q)
          frame_drop_q <= 1'b1;
      end
      end_first_s1     <= beat_end_first;
      end_second_s1    <= beat_end_second;
      end_carried_s1   <= beat_end_carried;
      carried_class_s1 <= frame_class_q;
      end_refund_s1    <= beat_end_refund;
      bd_cbf_ev_drop   <= accept ? beat_drops : {EV_W{1'b0}};

      // Charge only a beat that is taken outside a session start
      first_charged_s1   <= accept & ~bd_llr_tx_init_done & first_charged;
      second_charged_s1  <= accept & ~bd_llr_tx_init_done & second_charged;
      carried_charged_s1 <= accept & ~bd_llr_tx_init_done & frame_charged_q;
    end
  end

  // Output stage toward retry
  bd_cbf_tx_out #(
      .SEGS   (SEGS),
      .SEG_W  (SEG_W),
      .EMPTY_W(EMPTY_W),
      .CLASS_W(CLASS_W),
      .TAG_W  (TAG_W)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .accept             (accept),
      .retry_start_discard(retry_start_discard),
      .beat_kept          (beat_kept),
      .start_keep         (start_keep),
      .start_late         (start_late),
      .seg_end            (seg_end),
      .first_upto         (first_upto),
      .second_upto        (second_upto),
      .first_drop         (first_drop),
      .second_drop        (second_drop),
      .carried_drop       (frame_drop_q),
      .tx_data            (tx_data),
      .tx_err             (tx_err),
      .tx_empty           (tx_empty),
      .tx_class           (tx_class),
      .tx_ts_req          (tx_ts_req),
      .tx_ts_tag          (tx_ts_tag),
      .bd_cbf_tx_valid    (bd_cbf_tx_valid),
      .bd_llr_tx_ready    (bd_llr_tx_ready),
      .bd_cbf_tx_data     (bd_cbf_tx_data),
      .bd_cbf_tx_sop      (bd_cbf_tx_sop),
      .bd_cbf_tx_eop      (bd_cbf_tx_eop),
      .bd_cbf_tx_err      (bd_cbf_tx_err),
      .bd_cbf_tx_empty    (bd_cbf_tx_empty),
      .bd_cbf_tx_class    (bd_cbf_tx_class),
      .bd_cbf_tx_ts_req   (bd_cbf_tx_ts_req),
      .bd_cbf_tx_ts_tag   (bd_cbf_tx_ts_tag)
  );

endmodule
