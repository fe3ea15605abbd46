// MAC transmit input stage

module bd_mtx_in (
    clk,
    rst_n,
    tx_valid,
    tx_ready,
    tx_data,
    tx_sop,
    tx_eop,
    tx_err,
    tx_empty,
    tx_class,
    tx_ts_req,
    tx_ts_tag,
    bd_llr_seq,
    bd_llr_replay,
    bd_llr_tx_link,
    link_up,
    bd_cdc_remote_fault,
    bd_llr_abort,
    bd_llr_purge,
    bd_mtx_space_ok,
    bd_mtx_in_busy,
    bd_mtx_in_valid_s1,
    bd_mtx_in_data_s1,
    bd_mtx_in_use_s1,
    bd_mtx_in_sop_s1,
    bd_mtx_in_end_s1,
    bd_mtx_in_kind_s1,
    bd_mtx_in_bytes_s1,
    bd_mtx_in_short_s1,
    bd_mtx_in_k_s1,
    bd_mtx_in_len_s1,
    bd_mtx_in_class_s1,
    bd_mtx_in_seq_s1,
    bd_mtx_in_replay_s1,
    bd_mtx_in_ts_s1,
    bd_mtx_in_tag_s1,
    bd_mtx_in_ev_err_s1,
    bd_mtx_in_ev_over_s1,
    bd_mtx_in_ev_drop_s1,
    bd_mtx_in_ev_abort_s1,
    bd_mtx_in_crc_data_s1
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // client bus
  input wire tx_valid;
  output reg tx_ready;
  input wire [BD_MTX_DATA_W-1:0] tx_data;
  input wire [BD_MTX_SEGS-1:0] tx_sop;
  input wire [BD_MTX_SEGS-1:0] tx_eop;
  input wire [BD_MTX_SEGS-1:0] tx_err;
  input wire [BD_MTX_EMPTY_W-1:0] tx_empty;
  input wire [BD_MTX_CLASSES_W-1:0] tx_class;
  input wire [BD_MTX_SEGS-1:0] tx_ts_req;
  input wire [BD_MTX_TAGS_W-1:0] tx_ts_tag;
  input wire [BD_MTX_SEQS_W-1:0] bd_llr_seq;
  input wire [BD_MTX_REPLAYS_W-1:0] bd_llr_replay;
  input wire bd_llr_tx_link;

  // link state and requests
  input wire link_up;
  input wire bd_cdc_remote_fault;
  input wire bd_llr_abort;
  input wire bd_llr_purge;
  input wire bd_mtx_space_ok;
  output wire bd_mtx_in_busy;

  // beat for grouping, next cycle
  output reg bd_mtx_in_valid_s1;
  output reg [BD_MTX_DATA_W-1:0] bd_mtx_in_data_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_use_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_sop_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_end_s1;
  output reg [BD_MTX_SEGS*BD_MTX_KIND_W-1:0] bd_mtx_in_kind_s1;
  output reg [BD_MTX_SEGS*BD_MTX_BYTES_W-1:0] bd_mtx_in_bytes_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_short_s1;
  output reg [BD_MTX_SEGS*BD_MTX_K_W-1:0] bd_mtx_in_k_s1;
  output reg [BD_MTX_LENS_W-1:0] bd_mtx_in_len_s1;
  output reg [BD_MTX_CLASSES_W-1:0] bd_mtx_in_class_s1;
  output reg [BD_MTX_SEQS_W-1:0] bd_mtx_in_seq_s1;
  output reg [BD_MTX_REPLAYS_W-1:0] bd_mtx_in_replay_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_ts_s1;
  output reg [BD_MTX_TAGS_W-1:0] bd_mtx_in_tag_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_ev_err_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_ev_over_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_ev_drop_s1;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_ev_abort_s1;

  // beat for the CRC
  output reg [BD_MTX_DATA_W-1:0] bd_mtx_in_crc_data_s1;

  // Skid buffer of one beat. Ready drops for a cycle whenever a beat is held,
  // so the buffer empties after every stall instead of adding a cycle to each
  // beat for as long as the client keeps sending. The link flag of the beat is
  // held with it, because a frame is judged by the link as it was when the
  // client handed it over, not when it leaves the buffer.
  reg                      buf_full;
  reg                      buf_link;
  reg  [BD_MTX_BEAT_W-1:0] buf_beat;
  wire [BD_MTX_BEAT_W-1:0] live_beat;
  wire [BD_MTX_BEAT_W-1:0] sel_beat;
  wire                     accept;
  wire                     push;
  wire                     pop;
  wire                     buf_full_next;

  assign live_beat = {
    bd_llr_replay,
    bd_llr_seq,
    tx_ts_tag,
    tx_ts_req,
    tx_class,
    tx_empty,
    tx_err,
    tx_eop,
    tx_sop,
    tx_data
  };

  // Abort of the open frame. The pulse comes in a cycle without a client beat, so
  // it follows exactly the beat held at that time. Once that is through, an
  // abort-only beat ends the open frame and holds back everything behind it.
  reg  f_in;
  reg  f_abort;
  reg  abort_wait;
  wire abort_due = f_abort | bd_llr_abort;
  wire abort_ahead = bd_llr_abort ? buf_full : abort_wait;
  wire abort_block = abort_due & ~abort_ahead & f_in;
  wire abort_go = abort_block & ~bd_llr_purge;

  // Beat or abort still to pass
  assign bd_mtx_in_busy = buf_full | f_abort | abort_wait;

  // A purge drops the held beat, the pending abort and the open frame, and
  // passes nothing on in that cycle
  assign accept = tx_valid & tx_ready;
  assign sel_beat = buf_full ? buf_beat : live_beat;
  assign pop = buf_full & bd_mtx_space_ok & ~abort_block;
  assign push = accept & ~(~buf_full & bd_mtx_space_ok & ~abort_block);
  assign buf_full_next = ~bd_llr_purge & (push | (buf_full & ~pop));

  // Unpack the selected beat
  wire [BD_MTX_DATA_W-1:0] sel_data;
  wire [BD_MTX_SEGS-1:0] sel_sop;
  wire [BD_MTX_SEGS-1:0] sel_eop;
  wire [BD_MTX_SEGS-1:0] sel_err;
  wire [BD_MTX_EMPTY_W-1:0] sel_empty;
  wire [BD_MTX_CLASSES_W-1:0] sel_class;
  wire [BD_MTX_SEGS-1:0] sel_ts;
  wire [BD_MTX_TAGS_W-1:0] sel_tag;
  wire [BD_MTX_SEQS_W-1:0] sel_seq;
  wire [BD_MTX_REPLAYS_W-1:0] sel_replay;
  assign {
    sel_replay, sel_seq, sel_tag, sel_ts, sel_class, sel_empty, sel_err, sel_eop, sel_sop, sel_data
  } = sel_beat;
  wire    sel_valid = (buf_full | accept) & ~abort_block & ~bd_llr_purge;

  // Track link state and client frame position. Ready follows the link flag
  // of the cycle it opens, so beats wait upstream while the link is down. A
  // frame start is judged by the flag that comes with its beat, which holds
  // the link state of the cycle in which the client handed the beat over.
  reg     link_ok;
  wire    link_next = link_up & ~bd_cdc_remote_fault;
  wire    sel_link = buf_full ? buf_link : bd_llr_tx_link;
  reg     client_in_frame;
  reg     client_in_frame_next;
  integer c;
  always @(*) begin
    client_in_frame_next = client_in_frame;
    if (accept) begin
      for (c = 0; c < BD_MTX_SEGS; c = c + 1) begin
        if (tx_sop[c]) client_in_frame_next = 1'b1;
        if (tx_eop[c]) client_in_frame_next = 1'b0;
      end
    end
  end

  // Keep the client going while the link is down only up to the end of the frame it had open
  // when the link fell. Following the client's frame position instead kept tx_ready high for
  // the whole drop, because a beat that ends one frame can start the next.
  reg finish_open;
  wire finish_open_next = ~bd_llr_purge &
      (link_ok ? client_in_frame_next : (finish_open & ~(accept & (|tx_eop))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_full        <= 1'b0;
      buf_link        <= 1'b0;
      tx_ready        <= 1'b0;
      link_ok         <= 1'b0;
      client_in_frame <= 1'b0;
      finish_open     <= 1'b0;
    end else begin
      buf_full        <= buf_full_next;
      buf_link        <= accept ? bd_llr_tx_link : buf_link;
      link_ok         <= link_next;
      client_in_frame <= client_in_frame_next & ~bd_llr_purge;
      finish_open     <= finish_open_next;
      tx_ready        <= ~buf_full_next & (link_next | finish_open_next);
    end
  end

  // Take every accepted beat, because the copy is read only while the buffer is full
  always @(posedge clk) begin
    if (accept) buf_beat <= live_beat;
  end

  // Frame state
  reg     [          BD_MTX_SEG_CNT_W-1:0] f_cnt;
  reg                                      f_drop;
  reg                                      f_err;

  reg     [          BD_MTX_SEG_CNT_W-1:0] cnt_n;
  reg                                      in_n;
  reg                                      drop_n;
  reg                                      err_n;
  reg     [            BD_MTX_BYTES_W-1:0] seg_bytes;
  reg     [              BD_MTX_LEN_W-1:0] total;
  reg     [               BD_MTX_SEGS-1:0] use_c;
  reg     [               BD_MTX_SEGS-1:0] sop_c;
  reg     [               BD_MTX_SEGS-1:0] end_c;
  reg     [ BD_MTX_SEGS*BD_MTX_KIND_W-1:0] kind_c;
  reg     [BD_MTX_SEGS*BD_MTX_BYTES_W-1:0] bytes_c;
  reg     [               BD_MTX_SEGS-1:0] short_c;
  reg     [    BD_MTX_SEGS*BD_MTX_K_W-1:0] k_c;
  reg     [             BD_MTX_LENS_W-1:0] len_c;
  reg     [               BD_MTX_SEGS-1:0] ev_err_c;
  reg     [               BD_MTX_SEGS-1:0] ev_over_c;
  reg     [               BD_MTX_SEGS-1:0] ev_drop_c;
  reg     [               BD_MTX_SEGS-1:0] ev_abort_c;
  reg     [                        1023:0] data_c;
  integer                                  s;
  integer                                  b;

  // Segment states, computed side by side because a walk of the eight
  // segments does not fit behind the client bus input delay. An end mark
  // always leaves the next segment idle, so the state entering a segment
  // follows from the last end mark before it, any start after that, the link
  // and the oversize marks of a carried frame.
  reg     [                 BD_MTX_SEGS:0] in_at;
  reg     [                 BD_MTX_SEGS:0] drop_at;
  reg     [               BD_MTX_SEGS-1:0] start;
  reg     [               BD_MTX_SEGS-1:0] over;
  reg     [BD_MTX_SEGS*BD_MTX_BYTES_W-1:0] seg_bytes_c;
  reg     [          BD_MTX_SEG_CNT_W-1:0] carried_k;
  reg     [          BD_MTX_SEG_CNT_W-1:0] k;
  reg     [          BD_MTX_SEG_CNT_W-1:0] last_start;
  reg                                      drop_init;
  reg                                      end_seen;
  reg                                      start_seen;
  reg                                      over_seen;
  reg                                      carried;
  reg                                      err_acc;
  integer                                  j;

  localparam [BD_MTX_SEG_CNT_W-1:0] SEGS_CNT = BD_MTX_SEGS[BD_MTX_SEG_CNT_W-1:0];
  localparam [BD_MTX_BYTES_W-1:0] FULL_BYTES = BD_MTX_SEG_BYTES[BD_MTX_BYTES_W-1:0];
  localparam integer EMPTY_W = BD_MTX_EMPTY_W / BD_MTX_SEGS;
  localparam integer SEG_SHIFT = BD_MTX_BYTES_W - 1;

  always @(*) begin
    drop_init = f_drop & ~(abort_due & ~abort_ahead);

    // Find the byte count and oversize mark of every segment
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      seg_bytes_c[BD_MTX_BYTES_W*s+:BD_MTX_BYTES_W] = sel_eop[s] ?
          (FULL_BYTES - {{(BD_MTX_BYTES_W - EMPTY_W) {1'b0}}, sel_empty[EMPTY_W*s+:EMPTY_W]}) : FULL_BYTES;
      carried_k = f_cnt + s[BD_MTX_SEG_CNT_W-1:0];
      over[s] = (carried_k > BD_MTX_MAX_SEGS) ||
                ((carried_k == BD_MTX_MAX_SEGS) &&
                 (seg_bytes_c[BD_MTX_BYTES_W*s+:BD_MTX_BYTES_W] > BD_MTX_MAX_BYTES));
    end

    // Find the state entering every segment
    for (s = 0; s <= BD_MTX_SEGS; s = s + 1) begin
      end_seen   = 1'b0;
      start_seen = 1'b0;
      over_seen  = 1'b0;
      for (j = 0; j < s; j = j + 1) begin
        start_seen = (start_seen | sel_sop[j]) & ~sel_eop[j];
        end_seen   = end_seen | sel_eop[j];
        over_seen  = over_seen | over[j];
      end
      if (end_seen || (!drop_init && !f_in)) begin
        in_at[s]   = start_seen & sel_link;
        drop_at[s] = start_seen & ~sel_link;
      end else if (drop_init) begin
        in_at[s]   = 1'b0;
        drop_at[s] = 1'b1;
      end else begin
        in_at[s]   = (s == 0) || !over_seen;
        drop_at[s] = ~in_at[s];
      end
    end

    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      start[s] = sel_valid & ~in_at[s] & ~drop_at[s] & sel_sop[s] & sel_link;
    end
  end

  // Describe every segment
  always @(*) begin
    use_c      = {BD_MTX_SEGS{1'b0}};
    sop_c      = {BD_MTX_SEGS{1'b0}};
    end_c      = {BD_MTX_SEGS{1'b0}};
    kind_c     = {(BD_MTX_SEGS * BD_MTX_KIND_W) {1'b0}};
    bytes_c    = {(BD_MTX_SEGS * BD_MTX_BYTES_W) {1'b0}};
    short_c    = {BD_MTX_SEGS{1'b0}};
    k_c        = {(BD_MTX_SEGS * BD_MTX_K_W) {1'b0}};
    len_c      = {BD_MTX_LENS_W{1'b0}};
    ev_err_c   = {BD_MTX_SEGS{1'b0}};
    ev_over_c  = {BD_MTX_SEGS{1'b0}};
    ev_drop_c  = {BD_MTX_SEGS{1'b0}};
    ev_abort_c = {BD_MTX_SEGS{1'b0}};
    seg_bytes  = FULL_BYTES;
    total      = {BD_MTX_LEN_W{1'b0}};
    k          = f_cnt;
    carried    = 1'b1;
    err_acc    = f_err;
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      seg_bytes = seg_bytes_c[5*s+:5];

      // Count segments from the last start, or on from the carried frame
      carried = 1'b1;
      k = f_cnt + s[BD_MTX_SEG_CNT_W-1:0];
      for (j = 0; j <= s; j = j + 1) begin
        if (start[j]) begin
          carried = 1'b0;
          k = s[BD_MTX_SEG_CNT_W-1:0] - j[BD_MTX_SEG_CNT_W-1:0];
        end
      end

      // Collect the error marks of the frame so far
      err_acc = f_err & carried;
      for (j = 0; j <= s; j = j + 1) begin
        if (start[j]) err_acc = 1'b0;
        if (sel_valid && (in_at[j] || start[j])) err_acc = err_acc | sel_err[j];
      end

      // Discard a frame that starts while the link is down
      if (sel_valid && !in_at[s] && !drop_at[s] && sel_sop[s] && !sel_link) ev_drop_c[s] = 1'b1;

      if (sel_valid && (in_at[s] || start[s])) begin
        sop_c[s] = start[s];
        use_c[s] = 1'b1;
        total = {k, {SEG_SHIFT{1'b0}}} + {{(BD_MTX_LEN_W - BD_MTX_BYTES_W) {1'b0}}, seg_bytes};
        k_c[BD_MTX_K_W*s+:BD_MTX_K_W] = k[BD_MTX_K_W-1:0];
        short_c[s] = (k < BD_MTX_SHORT_SEGS) || ((k == BD_MTX_SHORT_SEGS) &&
                                                 (seg_bytes < BD_MTX_SHORT_BYTES));
        len_c[BD_MTX_LEN_W*s+:BD_MTX_LEN_W] = total;
        bytes_c[BD_MTX_BYTES_W*s+:BD_MTX_BYTES_W] = seg_bytes;
        if (in_at[s] && carried && over[s]) begin
          end_c[s] = 1'b1;
          kind_c[2*s+:2] = BD_MTX_END_ERROR;
          ev_over_c[s] = 1'b1;
        end else if (sel_eop[s]) begin
          end_c[s] = 1'b1;
          kind_c[2*s+:2] = err_acc ? BD_MTX_END_ERROR : BD_MTX_END_TERM;
          ev_err_c[s] = err_acc;
        end
      end
    end

    // Carry the frame state and the count of an open frame
    last_start = {BD_MTX_SEG_CNT_W{1'b0}};
    for (j = 0; j < BD_MTX_SEGS; j = j + 1) begin
      if (start[j]) last_start = j[BD_MTX_SEG_CNT_W-1:0];
    end
    in_n   = sel_valid ? in_at[BD_MTX_SEGS] : f_in;
    drop_n = sel_valid ? drop_at[BD_MTX_SEGS] : drop_init;
    err_n  = sel_valid ? err_acc : f_err;
    cnt_n  = f_cnt;
    if (sel_valid && (start != {BD_MTX_SEGS{1'b0}})) cnt_n = SEGS_CNT - last_start;
    else if (sel_valid) cnt_n = f_cnt + SEGS_CNT;

    // End the open frame in segment 0 with no data bytes
    if (abort_go) begin
      use_c[0] = 1'b1;
      end_c[0] = 1'b1;
      kind_c[BD_MTX_KIND_W-1:0] = BD_MTX_END_ABORT;
      bytes_c[BD_MTX_BYTES_W-1:0] = {BD_MTX_BYTES_W{1'b0}};
      k_c[BD_MTX_K_W-1:0] = f_cnt[BD_MTX_K_W-1:0];
      len_c[BD_MTX_LEN_W-1:0] = {f_cnt, {SEG_SHIFT{1'b0}}};
      ev_abort_c[0] = 1'b1;
      in_n = 1'b0;
      drop_n = 1'b0;
    end
  end

  // Clear bytes past the end
  always @(*) begin
    data_c = abort_go ? {BD_MTX_DATA_W{1'b0}} : sel_data;
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      for (b = 0; b < BD_MTX_SEG_BYTES; b = b + 1) begin
        if (end_c[s] && (b >= bytes_c[BD_MTX_BYTES_W*s+:BD_MTX_BYTES_W]))
          data_c[8*(BD_MTX_SEG_BYTES*s+b)+:8] = 8'd0;
      end
    end
  end

  // Invert the first four bytes of a frame for the CRC. The inversion stands
  // for the all-ones initial value, so every segment CRC can start from zero
  // and trailing zero fill can be removed afterwards. It is taken from the
  // registered beat because the client bus leaves no room for the CRC trees
  // in the input cycle.
  always @(*) begin
    bd_mtx_in_crc_data_s1 = bd_mtx_in_data_s1;
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      if (bd_mtx_in_sop_s1[s])
        bd_mtx_in_crc_data_s1[BD_MTX_SEG_W*s+:32] = ~bd_mtx_in_data_s1[BD_MTX_SEG_W*s+:32];
    end
  end

  // Apply the admission decision only at the registers. The stage works out
  // its results as if the beat fits, because the room is known late in the
  // cycle, and a beat that does not fit leaves the frame state as it was.
  wire room = bd_mtx_space_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_cnt                 <= {BD_MTX_SEG_CNT_W{1'b0}};
      f_in                  <= 1'b0;
      f_drop                <= 1'b0;
      f_err                 <= 1'b0;
      f_abort               <= 1'b0;
      abort_wait            <= 1'b0;
      bd_mtx_in_valid_s1    <= 1'b0;
      bd_mtx_in_use_s1      <= {BD_MTX_SEGS{1'b0}};
      bd_mtx_in_sop_s1      <= {BD_MTX_SEGS{1'b0}};
      bd_mtx_in_end_s1      <= {BD_MTX_SEGS{1'b0}};
      bd_mtx_in_kind_s1     <= {(BD_MTX_SEGS * BD_MTX_KIND_W) {1'b0}};
      bd_mtx_in_bytes_s1    <= {(BD_MTX_SEGS * BD_MTX_BYTES_W) {1'b0}};
      bd_mtx_in_short_s1    <= {BD_MTX_SEGS{1'b0}};
      bd_mtx_in_k_s1        <= {(BD_MTX_SEGS * BD_MTX_K_W) {1'b0}};
      bd_mtx_in_len_s1      <= {BD_MTX_LENS_W{1'b0}};
      bd_mtx_in_class_s1    <= {BD_MTX_CLASSES_W{1'b0}};
      bd_mtx_in_seq_s1      <= {BD_MTX_SEQS_W{1'b0}};
      bd_mtx_in_replay_s1   <= {BD_MTX_REPLAYS_W{1'b0}};
      bd_mtx_in_ts_s1       <= {BD_MTX_SEGS{1'b0}};
      bd_mtx_in_tag_s1      <= {BD_MTX_TAGS_W{1'b0}};
      bd_mtx_in_ev_err_s1   <= {BD_MTX_SEGS{1'b0}};
      bd_mtx_in_ev_over_s1  <= {BD_MTX_SEGS{1'b0}};
      bd_mtx_in_ev_drop_s1  <= {BD_MTX_SEGS{1'b0}};
      bd_mtx_in_ev_abort_s1 <= {BD_MTX_SEGS{1'b0}};
    end else begin
      f_cnt <= room ? cnt_n : f_cnt;
      f_in <= (room ? in_n : f_in) & ~bd_llr_purge;
      f_drop <= (room ? drop_n : drop_init) & ~bd_llr_purge;
      f_err <= room ? err_n : f_err;
      f_abort <= abort_due & ~(abort_go & room) & ~(~abort_ahead & ~f_in) & ~bd_llr_purge;
      abort_wait <= abort_ahead & ~pop & ~bd_llr_purge;
      bd_mtx_in_valid_s1 <= room & (sel_valid | abort_go);
      bd_mtx_in_use_s1 <= use_c & {BD_MTX_SEGS{room}};
      bd_mtx_in_sop_s1 <= sop_c & {BD_MTX_SEGS{room}};
      bd_mtx_in_end_s1 <= end_c & {BD_MTX_SEGS{room}};
      bd_mtx_in_kind_s1 <= kind_c & {(BD_MTX_SEGS * BD_MTX_KIND_W) {room}};
      bd_mtx_in_bytes_s1 <= bytes_c & {(BD_MTX_SEGS * BD_MTX_BYTES_W) {room}};
      bd_mtx_in_short_s1 <= short_c & {BD_MTX_SEGS{room}};
      bd_mtx_in_k_s1 <= k_c & {(BD_MTX_SEGS * BD_MTX_K_W) {room}};
      bd_mtx_in_len_s1 <= len_c & {BD_MTX_LENS_W{room}};
      bd_mtx_in_class_s1 <= sel_class;
      bd_mtx_in_seq_s1 <= sel_seq;
      bd_mtx_in_replay_s1 <= sel_replay;
      bd_mtx_in_ts_s1 <= sel_ts & sop_c & {BD_MTX_SEGS{room}};
      bd_mtx_in_tag_s1 <= sel_tag;
      bd_mtx_in_ev_err_s1 <= ev_err_c & {BD_MTX_SEGS{room}};
      bd_mtx_in_ev_over_s1 <= ev_over_c & {BD_MTX_SEGS{room}};
      bd_mtx_in_ev_drop_s1 <= ev_drop_c & {BD_MTX_SEGS{room}};
      bd_mtx_in_ev_abort_s1 <= ev_abort_c & {BD_MTX_SEGS{room}};
    end
  end

  // Register the beat data whether or not it fits. It is used only with a valid
  // beat, and a select by the room would put the late decision on every bit.
  always @(posedge clk) begin
    bd_mtx_in_data_s1 <= data_c;
  end

endmodule
