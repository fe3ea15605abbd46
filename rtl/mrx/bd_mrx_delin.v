// MAC receive frame delineation

module bd_mrx_delin (
    clk,
    rst_n,
    bd_cdc_valid,
    bd_cdc_words,
    bd_cdc_ctrl,
    bd_cdc_poison,
    bd_cdc_first,
    bd_cdc_byp,
    bd_cdc_age,
    bd_cdc_verdict_valid,
    bd_cdc_verdict_bad,
    bd_mrx_delin_seg,
    bd_mrx_delin_count,
    bd_mrx_delin_patch,
    bd_mrx_delin_patch_status,
    bd_mrx_delin_tail_open,
    bd_mrx_delin_pend,
    bd_mrx_delin_carry_ts,
    bd_mrx_delin_pend_start,
    time_now,
    bd_mrx_delin_sof_s1,
    bd_mrx_delin_sof_time_s1,
    bd_mrx_delin_sof_age_s1,
    bd_mrx_delin_sof_byp_s1,
    bd_mrx_msg_valid,
    bd_mrx_msg,
    bd_mrx_ack_valid,
    bd_mrx_ack,
    bd_mrx_ev_msg_drop,
    bd_mrx_ev_empty_frame,
    bd_mrx_ev_verdict_bad
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // beat stream from the crossing
  input wire bd_cdc_valid;
  input wire [BD_WORDS_W-1:0] bd_cdc_words;
  input wire [BD_WORDS_PER_BEAT-1:0] bd_cdc_ctrl;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_cdc_poison;
  input wire bd_cdc_first;
  input wire bd_cdc_byp;
  input wire [BD_BLOCKS_PER_BEAT * BD_MRX_AGE_W-1:0] bd_cdc_age;
  input wire bd_cdc_verdict_valid;
  input wire bd_cdc_verdict_bad;

  // segments completed this beat, written at the end of the cycle
  output reg [BD_MRX_BEAT_SEGS * BD_MRX_SE_W-1:0] bd_mrx_delin_seg;
  output reg [BD_MRX_COUNT_W-1:0] bd_mrx_delin_count;

  // end of a frame whose last segment is already buffered
  output reg bd_mrx_delin_patch;
  output reg [BD_MRX_STATUS_W-1:0] bd_mrx_delin_patch_status;

  // last buffered segment belongs to an open frame
  output reg bd_mrx_delin_tail_open;

  // first segment of the beat is the half segment carried from the last beat, and the half
  // segment kept for the next beat holds a stamped frame start
  output wire bd_mrx_delin_pend;
  output wire bd_mrx_delin_carry_ts;

  // the half segment kept for the next beat holds a frame start, given a cycle ahead
  output wire bd_mrx_delin_pend_start;
  input wire [BD_TIME_W-1:0] time_now;

  // frames that reached their first byte, with their start time and age
  output reg [BD_MRX_STAMPS-1:0] bd_mrx_delin_sof_s1;
  output reg [BD_MRX_STAMPS * BD_TIME_W-1:0] bd_mrx_delin_sof_time_s1;
  output reg [BD_MRX_STAMPS * BD_MRX_AGE_W-1:0] bd_mrx_delin_sof_age_s1;
  output reg [BD_MRX_STAMPS-1:0] bd_mrx_delin_sof_byp_s1;

  // messages, one a block
  output reg [BD_BLOCKS_PER_BEAT-1:0] bd_mrx_msg_valid;
  output reg [BD_BLOCKS_PER_BEAT * BD_MSG_W-1:0] bd_mrx_msg;

  // cumulative ACK of the last START word, with the messages of its beat
  output wire bd_mrx_ack_valid;
  output wire [BD_SEQ_W-1:0] bd_mrx_ack;

  // events
  output reg [BD_MRX_EV_MSG_W-1:0] bd_mrx_ev_msg_drop;
  output reg [BD_MRX_EV_EMPTY_W-1:0] bd_mrx_ev_empty_frame;
  output reg bd_mrx_ev_verdict_bad;

  localparam integer SW = BD_MRX_SE_W;
  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer BLOCKS = BD_BLOCKS_PER_BEAT;
  localparam integer BLOCK_WORDS = WORDS / BLOCKS;
  localparam integer HALF_W = BD_WORD_W;
  localparam integer SEGS = BD_MRX_BEAT_SEGS;
  localparam integer BYTES_W = BD_MRX_BYTES_W;
  localparam integer CNT_W = BD_MRX_BEAT_HALVES_W;
  localparam integer SLOT_W = BD_MRX_SLOT_W;
  localparam integer ST_W = BD_MRX_STATUS_W;
  localparam integer AGE_W = BD_MRX_AGE_W;
  localparam integer HC_W = BD_MRX_HALF_CNT_W;
  localparam integer SEG_IDX_W = BD_MRX_COUNT_W;
  localparam integer EMPTY_W = BD_MRX_EMPTY_W;
  localparam integer TERM_W = BD_MRX_TERM_BYTES_W;
  localparam integer BYTE_W = BD_MRX_BYTE_W;

  // Rank of a frame start in its beat, saturating at two
  localparam integer RANK_W = BD_MRX_RANK_W;
  localparam [RANK_W-1:0] RANK_MANY = 2;

  // Carried half counts are exact below sixteen, which covers the minimum length
  localparam integer LOW_W = CNT_W - 1;

  // Frame fields as they sit in a segment entry, class lowest
  localparam integer FIELD_W = BD_CLASS_W + BD_SEQ_W + BD_REPLAY_W;
  localparam integer FA_W = FIELD_W + AGE_W;

  localparam [HC_W-1:0] MAX_HALVES = BD_MRX_MAX_HALVES[HC_W-1:0];
  localparam [BYTES_W-1:0] WORD_BYTES = BD_MRX_WORD_BYTES[BYTES_W-1:0];
  localparam [CNT_W:0] MIN_HALVES = BD_MRX_MIN_HALVES[CNT_W:0];

  integer                    w;
  integer                    s;
  integer                    step;

  // Hold bypass beats for their verdicts
  wire                       hold_valid;
  wire    [  BD_WORDS_W-1:0] hold_words;
  wire    [       WORDS-1:0] hold_ctrl;
  wire    [      BLOCKS-1:0] hold_poison;
  wire                       hold_first;
  wire                       hold_byp;
  wire    [BLOCKS*AGE_W-1:0] hold_age;
  wire    [   BD_TIME_W-1:0] hold_time;

  bd_mrx_hold u_hold (
      .clk               (clk),
      .rst_n             (rst_n),
      .bd_cdc_valid      (bd_cdc_valid),
      .bd_cdc_words      (bd_cdc_words),
      .bd_cdc_ctrl       (bd_cdc_ctrl),
      .bd_cdc_poison     (bd_cdc_poison),
      .bd_cdc_first      (bd_cdc_first),
      .bd_cdc_byp        (bd_cdc_byp),
      .bd_cdc_age        (bd_cdc_age),
      .time_now          (time_now),
      .bd_mrx_hold_valid (hold_valid),
      .bd_mrx_hold_words (hold_words),
      .bd_mrx_hold_ctrl  (hold_ctrl),
      .bd_mrx_hold_poison(hold_poison),
      .bd_mrx_hold_first (hold_first),
      .bd_mrx_hold_byp   (hold_byp),
      .bd_mrx_hold_age   (hold_age),
      .bd_mrx_hold_time  (hold_time)
  );

  // Classify every word of the beat
  wire                       valid_s1;
  wire                       first_s1;
  wire                       byp_s1;
  wire [          WORDS-1:0] start_s1;
  wire [          WORDS-1:0] end_s1;
  wire [          WORDS-1:0] half_s1;
  wire [          WORDS-1:0] msg_first_s1;
  wire [BD_MRX_EV_MSG_W-1:0] msg_drop_s1;
  wire                       ack_valid_s1;
  wire [       BD_SEQ_W-1:0] ack_s1;
  wire [     ST_W*WORDS-1:0] status_s1;
  wire [  BYTES_W*WORDS-1:0] bytes_s1;
  wire [   HALF_W*WORDS-1:0] data_s1;
  wire [     FA_W*WORDS-1:0] fields_s1;
  wire [      BD_TIME_W-1:0] time_s1;

  bd_mrx_delin_word u_word (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bd_cdc_valid            (hold_valid),
      .bd_cdc_words            (hold_words),
      .bd_cdc_ctrl             (hold_ctrl),
      .bd_cdc_poison           (hold_poison),
      .bd_cdc_first            (hold_first),
      .bd_cdc_byp              (hold_byp),
      .bd_cdc_age              (hold_age),
      .time_now                (hold_time),
      .bd_mrx_word_valid_s1    (valid_s1),
      .bd_mrx_word_first_s1    (first_s1),
      .bd_mrx_word_byp_s1      (byp_s1),
      .bd_mrx_word_start_s1    (start_s1),
      .bd_mrx_word_end_s1      (end_s1),
      .bd_mrx_word_half_s1     (half_s1),
      .bd_mrx_word_msg_first_s1(msg_first_s1),
      .bd_mrx_word_msg_drop_s1 (msg_drop_s1),
      .bd_mrx_word_ack_valid_s1(ack_valid_s1),
      .bd_mrx_word_ack_s1      (ack_s1),
      .bd_mrx_word_status_s1   (status_s1),
      .bd_mrx_word_bytes_s1    (bytes_s1),
      .bd_mrx_word_data_s1     (data_s1),
      .bd_mrx_word_fields_s1   (fields_s1),
      .bd_mrx_word_time_s1     (time_s1)
  );

  // Verdicts wait for the first beat of their codeword
  wire need = valid_s1 & byp_s1 & first_s1;
  wire head_bad;
  wire bad_now;

  bd_mrx_delin_verdict u_verdict (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bd_cdc_verdict_valid   (bd_cdc_verdict_valid),
      .bd_cdc_verdict_bad     (bd_cdc_verdict_bad),
      .bd_mrx_verdict_need    (need),
      .bd_mrx_verdict_head_bad(head_bad),
      .bd_mrx_verdict_bad_now (bad_now)
  );

  // A bad bypass codeword poisons every block of the beat. The verdict can arrive in this very
  // cycle, so the beat is delineated as if clean and the poisoned outcome is chosen at the end.
  wire                   kill = valid_s1 & byp_s1 & bad_now;

  // Frame state carried between beats
  reg                    f_in;
  reg  [       HC_W-1:0] f_halves;
  reg  [    FIELD_W-1:0] f_fields;
  reg  [  BD_TIME_W-1:0] f_time;
  reg  [      AGE_W-1:0] f_age;
  reg                    f_byp;
  reg                    pend;
  reg  [         SW-1:0] pend_seg;
  reg                    tail_open;

  // Run the prefixes over the words, inclusive of each word: an end seen and whether the last
  // one was a start, a start seen, halves since the last start, and the last start's fields
  reg  [      WORDS-1:0] p_end;
  reg  [      WORDS-1:0] p_end_start;
  reg  [      WORDS-1:0] p_start;
  reg  [CNT_W*WORDS-1:0] p_halves;
  reg  [ FA_W*WORDS-1:0] p_fields;
  always @(*) begin
    p_end       = end_s1;
    p_end_start = start_s1;
    p_start     = start_s1;
    p_fields    = fields_s1;
    for (w = 0; w < WORDS; w = w + 1) p_halves[CNT_W*w+:CNT_W] = {{(CNT_W - 1) {1'b0}}, half_s1[w]};
    for (step = 1; step < WORDS; step = step * 2) begin
      for (w = WORDS - 1; w >= step; w = w - 1) begin
        if (!p_end[w]) p_end_start[w] = p_end_start[w-step];
        p_end[w] = p_end[w] | p_end[w-step];
        if (!p_start[w]) begin
          p_halves[CNT_W*w+:CNT_W] = p_halves[CNT_W*w+:CNT_W] + p_halves[CNT_W*(w-step)+:CNT_W];
          p_fields[FA_W*w+:FA_W]   = p_fields[FA_W*(w-step)+:FA_W];
        end
        p_start[w] = p_start[w] | p_start[w-step];
      end
    end
  end

  // Work out the room left before the maximum length from the carried count alone
  wire [         HC_W:0] room = {1'b0, MAX_HALVES} - {1'b0, f_halves};
  wire                   room_none = room[HC_W];
  wire                   room_near = (room[HC_W-1:CNT_W] == {(HC_W - CNT_W) {1'b0}});
  wire                   f_big = (f_halves[HC_W-1:LOW_W] != {(HC_W - LOW_W) {1'b0}});

  // Look one word back: the state in front of every word
  wire [      WORDS-1:0] car = ~{p_start[WORDS-2:0], 1'b0};
  wire [      WORDS-1:0] ended = {p_end[WORDS-2:0], 1'b0};
  wire [      WORDS-1:0] ended_start = {p_end_start[WORDS-2:0], 1'b0};
  wire [CNT_W*WORDS-1:0] prior = {p_halves[CNT_W*(WORDS-1)-1:0], {CNT_W{1'b0}}};
  wire [ FA_W*WORDS-1:0] fields_before = {p_fields[FA_W*(WORDS-1)-1:0], {FA_W{1'b0}}};

  // Find the word where a frame past the maximum gets its first byte over the limit
  reg  [      WORDS-1:0] over_any;
  reg  [      WORDS-1:0] over_before;
  always @(*) begin
    for (w = 0; w < WORDS; w = w + 1) begin
      over_any[w] = f_in & ~ended[w] & half_s1[w] &
          (room_none | (room_near & (prior[CNT_W*w+:CNT_W] >= room[CNT_W-1:0])));
    end
    for (w = 0; w < WORDS; w = w + 1) over_before[w] = |(over_any & ~({WORDS{1'b1}} << w));
  end

  // Settle every word's frame state, length and status
  reg [        WORDS-1:0] in_b;
  reg [        WORDS-1:0] over;
  reg [        WORDS-1:0] half;
  reg [        WORDS-1:0] ends;
  reg [        WORDS-1:0] sop;
  reg [        WORDS-1:0] pad;
  reg [        WORDS-1:0] here;
  reg [        WORDS-1:0] empty_end;
  reg [  CNT_W*WORDS-1:0] step_n;
  reg [   ST_W*WORDS-1:0] status_end;
  reg [BYTES_W*WORDS-1:0] hbytes;
  reg [        LOW_W-1:0] carried_low;
  reg [          CNT_W:0] total;
  reg                     big;
  always @(*) begin
    total = {(CNT_W + 1) {1'b0}};
    big = 1'b0;
    carried_low = {LOW_W{1'b0}};
    for (w = 0; w < WORDS; w = w + 1) begin
      in_b[w] = ended[w] ? ended_start[w] : (f_in & ~over_before[w]);
      over[w] = over_any[w] & ~over_before[w];
      half[w] = in_b[w] & half_s1[w] & ~over[w];
      ends[w] = in_b[w] & (end_s1[w] | over[w]);
      hbytes[BYTES_W*w+:BYTES_W] = bytes_s1[BYTES_W*w+:BYTES_W];

      // Halves of the frame up to and including this word, exact below sixteen
      carried_low = car[w] ? f_halves[LOW_W-1:0] : {LOW_W{1'b0}};
      big = car[w] & f_big;
      total = {{(CNT_W + 1 - LOW_W) {1'b0}}, carried_low} + {1'b0, prior[CNT_W*w+:CNT_W]} +
          {{CNT_W{1'b0}}, half[w]};
      sop[w] = half[w] & ~big & (total == {{CNT_W{1'b0}}, 1'b1});

      // A half slot is padded at every frame end that leaves a segment half full
      pad[w] = ends[w] & ((car[w] & pend) ^ prior[CNT_W*w] ^ half[w]);
      step_n[CNT_W*w+:CNT_W] = {{(CNT_W - 1) {1'b0}}, half[w]} + {{(CNT_W - 1) {1'b0}}, pad[w]};
      here[w] = ~car[w] | pend | (prior[CNT_W*w+:CNT_W] != {CNT_W{1'b0}}) | half[w];

      // Check the length at the end, where only the last half can be short of eight bytes
      empty_end[w] = ends[w] & ~big & (total == {(CNT_W + 1) {1'b0}});
      status_end[ST_W*w+:ST_W] = over[w] ? BD_MRX_ST_OVER : status_s1[ST_W*w+:ST_W];
      if ((status_end[ST_W*w+:ST_W] == BD_ST_OK) && !big && ((total < MIN_HALVES) ||
          ((total == MIN_HALVES) && half[w] && (hbytes[BYTES_W*w+:BYTES_W] != WORD_BYTES))))
        status_end[ST_W*w+:ST_W] = BD_ST_LENGTH;
    end
  end

  // Number the frame starts and give the first two their stamps
  reg [RANK_W*WORDS-1:0] p_sop;
  always @(*) begin
    for (w = 0; w < WORDS; w = w + 1) p_sop[RANK_W*w+:RANK_W] = {{(RANK_W - 1) {1'b0}}, sop[w]};
    for (step = 1; step < WORDS; step = step * 2) begin
      for (w = WORDS - 1; w >= step; w = w - 1) begin
        if (p_sop[RANK_W*w+1] | p_sop[RANK_W*(w-step)+1] |
            (p_sop[RANK_W*w] & p_sop[RANK_W*(w-step)]))
          p_sop[RANK_W*w+:RANK_W] = RANK_MANY;
        else p_sop[RANK_W*w+:RANK_W] = p_sop[RANK_W*w+:RANK_W] | p_sop[RANK_W*(w-step)+:RANK_W];
      end
    end
  end

  wire [RANK_W*WORDS-1:0] sop_rank = {p_sop[RANK_W*(WORDS-1)-1:0], {RANK_W{1'b0}}};

  // Sum the half slots in front of every word
  reg [SLOT_W*WORDS-1:0] p_slot;
  reg [SLOT_W*WORDS-1:0] slot;
  wire [SLOT_W*WORDS-1:0] slot_before = {p_slot[SLOT_W*(WORDS-1)-1:0], {SLOT_W{1'b0}}};
  reg [SLOT_W*WORDS-1:0] after;
  reg [SEG_IDX_W*WORDS-1:0] last;
  always @(*) begin
    for (w = 0; w < WORDS; w = w + 1) p_slot[SLOT_W*w+:SLOT_W] = step_n[CNT_W*w+:CNT_W];
    for (step = 1; step < WORDS; step = step * 2) begin
      for (w = WORDS - 1; w >= step; w = w - 1)
      p_slot[SLOT_W*w+:SLOT_W] = p_slot[SLOT_W*w+:SLOT_W] + p_slot[SLOT_W*(w-step)+:SLOT_W];
    end
    for (w = 0; w < WORDS; w = w + 1) begin
      slot[SLOT_W*w+:SLOT_W] = {{(SLOT_W - 1) {1'b0}}, pend} + slot_before[SLOT_W*w+:SLOT_W];
      after[SLOT_W*w+:SLOT_W] = slot[SLOT_W*w+:SLOT_W] + {{(SLOT_W - 1) {1'b0}}, half[w]};
      last[SEG_IDX_W*w+:SEG_IDX_W] = after[SLOT_W*w+1+:SEG_IDX_W] -
          {{(SEG_IDX_W - 1) {1'b0}}, ~after[SLOT_W*w]};
    end
  end

  wire [SLOT_W-1:0] slot_end = {{(SLOT_W - 1) {1'b0}}, pend} + p_slot[SLOT_W*(WORDS-1)+:SLOT_W];

  // Pick the fields and age of the frame each word belongs to
  reg [FA_W*WORDS-1:0] frame_fa;
  always @(*) begin
    for (w = 0; w < WORDS; w = w + 1)
    frame_fa[FA_W*w+:FA_W] = car[w] ? {f_age, f_fields} : fields_before[FA_W*w+:FA_W];
  end

  // Place the halves and mark starts and ends
  reg [SW*SEGS-1:0] seg_c;
  reg [  WORDS-1:0] at_low;
  reg [  WORDS-1:0] at_high;
  reg [  WORDS-1:0] at_end;
  reg [ HALF_W-1:0] low_data;
  reg [ HALF_W-1:0] high_data;
  reg [ TERM_W-1:0] low_left;
  reg [ TERM_W-1:0] high_left;
  reg [FIELD_W-1:0] seg_fields;
  reg [   ST_W-1:0] seg_status;
  reg [ HALF_W-1:0] word_data;
  reg [ TERM_W-1:0] word_left;
  reg [     SW-1:0] entry;
  always @(*) begin
    seg_c   = {(SW * SEGS) {1'b0}};
    at_low  = {WORDS{1'b0}};
    at_high = {WORDS{1'b0}};
    at_end  = {WORDS{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      low_data   = {HALF_W{1'b0}};
      high_data  = {HALF_W{1'b0}};
      low_left   = {TERM_W{1'b0}};
      high_left  = {TERM_W{1'b0}};
      seg_fields = {FIELD_W{1'b0}};
      seg_status = {ST_W{1'b0}};
      entry      = ((s == 0) && pend) ? pend_seg : {SW{1'b0}};
      for (w = 0; w < WORDS; w = w + 1) begin
        at_low[w] = half[w] & (slot[SLOT_W*w+:SLOT_W] == {s[SEG_IDX_W-1:0], 1'b0});
        at_high[w] = half[w] & (slot[SLOT_W*w+:SLOT_W] == {s[SEG_IDX_W-1:0], 1'b1});
        at_end[w] = ends[w] & ~empty_end[w] & here[w] &
            (last[SEG_IDX_W*w+:SEG_IDX_W] == s[SEG_IDX_W-1:0]);
        word_data = data_s1[HALF_W*w+:HALF_W];
        word_left = WORD_BYTES[TERM_W-1:0] - hbytes[BYTES_W*w+:TERM_W];
        low_data = low_data | ({HALF_W{at_low[w]}} & word_data);
        high_data = high_data | ({HALF_W{at_high[w]}} & word_data);
        low_left = low_left | ({TERM_W{at_low[w]}} & word_left);
        high_left = high_left | ({TERM_W{at_high[w]}} & word_left);
        seg_fields = seg_fields |
            ({FIELD_W{sop[w] & (at_low[w] | at_high[w])}} & frame_fa[FA_W*w+:FIELD_W]);
        seg_status = seg_status | ({ST_W{at_end[w]}} & status_end[ST_W*w+:ST_W]);
        if (sop[w] & (at_low[w] | at_high[w])) begin
          entry[BD_MRX_SE_SOP] = 1'b1;
          if (sop_rank[RANK_W*w+1] == 1'b0) entry[BD_MRX_SE_TS] = 1'b1;
        end
        if (at_end[w]) entry[BD_MRX_SE_EOP] = 1'b1;
      end

      // The high half sets the empty count of a full segment
      entry[0+:HALF_W] = entry[0+:HALF_W] | low_data;
      entry[HALF_W+:HALF_W] = entry[HALF_W+:HALF_W] | high_data;
      if (|at_high) entry[BD_MRX_SE_EMPTY+:EMPTY_W] = {1'b0, high_left};
      else if (|at_low) entry[BD_MRX_SE_EMPTY+:EMPTY_W] = {1'b1, low_left};
      entry[BD_MRX_SE_CLASS+:FIELD_W] = entry[BD_MRX_SE_CLASS+:FIELD_W] | seg_fields;
      entry[BD_MRX_SE_STATUS+:ST_W] = entry[BD_MRX_SE_STATUS+:ST_W] | seg_status;
      seg_c[SW*s+:SW] = entry;
    end
  end

  // Close a frame whose segments are all buffered with a patch, and count empty frames
  reg                         patch_c;
  reg [             ST_W-1:0] patch_status_c;
  reg [BD_MRX_EV_EMPTY_W-1:0] empty_c;
  always @(*) begin
    patch_c        = 1'b0;
    patch_status_c = BD_ST_OK;
    empty_c        = {BD_MRX_EV_EMPTY_W{1'b0}};
    for (w = 0; w < WORDS; w = w + 1) begin
      if (ends[w] & ~empty_end[w] & ~here[w]) begin
        patch_c        = 1'b1;
        patch_status_c = status_end[ST_W*w+:ST_W];
      end
      empty_c = empty_c + {{(BD_MRX_EV_EMPTY_W - 1) {1'b0}}, empty_end[w]};
    end
  end

  // Take the stamps of the first two frame starts
  reg [          BD_MRX_STAMPS-1:0] sof_c;
  reg [BD_MRX_STAMPS*BD_TIME_W-1:0] sof_time_c;
  reg [    BD_MRX_STAMPS*AGE_W-1:0] sof_age_c;
  reg [          BD_MRX_STAMPS-1:0] sof_byp_c;
  reg [          BD_MRX_STAMPS-1:0] sof_car;
  reg                               ranked;
  always @(*) begin
    sof_c      = {BD_MRX_STAMPS{1'b0}};
    sof_time_c = {(BD_MRX_STAMPS * BD_TIME_W) {1'b0}};
    sof_age_c  = {(BD_MRX_STAMPS * AGE_W) {1'b0}};
    sof_byp_c  = {BD_MRX_STAMPS{1'b0}};
    sof_car    = {BD_MRX_STAMPS{1'b0}};
    ranked     = 1'b0;
    for (s = 0; s < BD_MRX_STAMPS; s = s + 1) begin
      for (w = 0; w < WORDS; w = w + 1) begin
        ranked = sop[w] & (sop_rank[RANK_W*w+:RANK_W] == s[RANK_W-1:0]);
        sof_c[s] = sof_c[s] | ranked;
        sof_car[s] = sof_car[s] | (ranked & car[w]);
        sof_age_c[AGE_W*s+:AGE_W] = sof_age_c[AGE_W*s+:AGE_W] |
            ({AGE_W{ranked}} & frame_fa[FA_W*w+FIELD_W+:AGE_W]);
      end
      if (sof_c[s]) begin
        sof_time_c[BD_TIME_W*s+:BD_TIME_W] = sof_car[s] ? f_time : time_s1;
        sof_byp_c[s] = sof_car[s] ? f_byp : byp_s1;
      end
    end
  end

  // Leave messages from the classified beat without another register, so they keep the
  // latency of one cycle
  always @(*) begin
    bd_mrx_msg_valid   = {BLOCKS{1'b0}};
    bd_mrx_msg         = {(BLOCKS * BD_MSG_W) {1'b0}};
    bd_mrx_ev_msg_drop = kill ? {BD_MRX_EV_MSG_W{1'b0}} : msg_drop_s1;
    for (w = 0; w < WORDS; w = w + 1) begin
      if (msg_first_s1[w] && !kill) begin
        bd_mrx_msg_valid[w/BLOCK_WORDS] = 1'b1;
        bd_mrx_msg[BD_MSG_W*(w/BLOCK_WORDS)+:BD_MSG_W] = data_s1[HALF_W*w+BYTE_W+:BD_MSG_W];
      end
    end
  end

  // A poisoned bypass beat loses its ACK with its messages
  assign bd_mrx_ack_valid = ack_valid_s1 & ~kill;
  assign bd_mrx_ack       = ack_s1;

  // End the open frame at the first word of a poisoned beat, in its buffered segment or by a
  // patch, and place nothing else
  wire          kill_empty = f_in & (f_halves == {HC_W{1'b0}});
  wire          kill_eop = f_in & ~kill_empty & pend;
  wire          kill_patch = f_in & ~kill_empty & ~pend;
  reg  [SW-1:0] kill_seg;
  always @(*) begin
    kill_seg = pend ? pend_seg : {SW{1'b0}};
    if (kill_eop) begin
      kill_seg[BD_MRX_SE_EOP] = 1'b1;
      kill_seg[BD_MRX_SE_STATUS+:ST_W] = BD_ST_POISON;
    end
  end

  // Hand the segments to the buffer
  wire                 in_end = ~kill & (start_s1[WORDS-1] | (in_b[WORDS-1] & ~ends[WORDS-1]));
  wire                 car_end = kill | ~p_start[WORDS-1];
  wire [    CNT_W-1:0] fc_end = kill ? {CNT_W{1'b0}} : p_halves[CNT_W*(WORDS-1)+:CNT_W];
  wire                 here_end = (car_end & pend) | (fc_end != {CNT_W{1'b0}});
  wire                 pend_next = in_end & slot_end[0];
  wire [SEG_IDX_W-1:0] count_c = slot_end[SLOT_W-1:1];
  wire [SEG_IDX_W-1:0] count_out = kill ? {{(SEG_IDX_W - 1) {1'b0}}, pend & f_in} : count_c;
  wire                 patch_out = kill ? kill_patch : patch_c;
  always @(*) begin
    bd_mrx_delin_seg          = kill ? {{(SW * (SEGS - 1)) {1'b0}}, kill_seg} : seg_c;
    bd_mrx_delin_count        = count_out;
    bd_mrx_delin_patch        = patch_out;
    bd_mrx_delin_patch_status = kill ? (kill_patch ? BD_ST_POISON : BD_ST_OK) : patch_status_c;
    if (count_out != {SEG_IDX_W{1'b0}}) bd_mrx_delin_tail_open = in_end & ~slot_end[0] & here_end;
    else bd_mrx_delin_tail_open = tail_open & ~patch_out;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_in                     <= 1'b0;
      f_halves                 <= {HC_W{1'b0}};
      f_fields                 <= {FIELD_W{1'b0}};
      f_time                   <= {BD_TIME_W{1'b0}};
      f_age                    <= {AGE_W{1'b0}};
      f_byp                    <= 1'b0;
      pend                     <= 1'b0;
      tail_open                <= 1'b0;
      bd_mrx_delin_sof_s1      <= {BD_MRX_STAMPS{1'b0}};
      bd_mrx_delin_sof_time_s1 <= {(BD_MRX_STAMPS * BD_TIME_W) {1'b0}};
      bd_mrx_delin_sof_age_s1  <= {(BD_MRX_STAMPS * AGE_W) {1'b0}};
      bd_mrx_delin_sof_byp_s1  <= {BD_MRX_STAMPS{1'b0}};
      bd_mrx_ev_empty_frame    <= {BD_MRX_EV_EMPTY_W{1'b0}};
      bd_mrx_ev_verdict_bad    <= 1'b0;
    end else begin
      f_in <= in_end;
      f_halves                 <= car_end ? f_halves + {{(HC_W - CNT_W) {1'b0}}, fc_end} :
          {{(HC_W - CNT_W) {1'b0}}, fc_end};
      if (!car_end) begin
        f_fields <= p_fields[FA_W*(WORDS-1)+:FIELD_W];
        f_time   <= time_s1;
        f_age    <= p_fields[FA_W*(WORDS-1)+FIELD_W+:AGE_W];
        f_byp    <= byp_s1;
      end
      pend                     <= pend_next;
      tail_open                <= bd_mrx_delin_tail_open;
      bd_mrx_delin_sof_s1      <= kill ? {BD_MRX_STAMPS{1'b0}} : sof_c;
      bd_mrx_delin_sof_time_s1 <= kill ? {(BD_MRX_STAMPS * BD_TIME_W) {1'b0}} : sof_time_c;
      bd_mrx_delin_sof_age_s1  <= kill ? {(BD_MRX_STAMPS * AGE_W) {1'b0}} : sof_age_c;
      bd_mrx_delin_sof_byp_s1  <= kill ? {BD_MRX_STAMPS{1'b0}} : sof_byp_c;
      bd_mrx_ev_empty_frame    <= kill ? {{(BD_MRX_EV_EMPTY_W - 1) {1'b0}}, kill_empty} : empty_c;
      bd_mrx_ev_verdict_bad    <= need & head_bad;
    end
  end

  // Keep the half full segment of the open frame for the next beat
  reg [SW-1:0] pend_seg_c;
  always @(*) begin
    pend_seg_c = {SW{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      if (count_c == s[SEG_IDX_W-1:0]) pend_seg_c = seg_c[SW*s+:SW];
    end
  end

  // Tell the buffer when its first segment is the carried half segment
  assign bd_mrx_delin_pend = pend;

  // Report a stamped start only in the beat that forms its half segment, not in the beats that
  // hold it unchanged
  assign bd_mrx_delin_carry_ts = pend_next & (~pend | (count_c != {SEG_IDX_W{1'b0}})) &
      pend_seg_c[BD_MRX_SE_SOP] & pend_seg_c[BD_MRX_SE_TS];

  assign bd_mrx_delin_pend_start = pend_next & pend_seg_c[BD_MRX_SE_SOP];

  // Payload registers need no reset
  always @(posedge clk) begin
    if (pend_next) pend_seg <= pend_seg_c;
  end

endmodule
