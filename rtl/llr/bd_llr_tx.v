// Retry transmit path

module bd_llr_tx (
    clk,
    rst_n,
    retry_on,
    link_ok,
    session_up,
    session_start,
    session_drop,
    cfg_llr_replay_timeout,
    tx_valid,
    tx_ready,
    tx_sop,
    tx_eop,
    bd_cbf_tx_valid,
    bd_cbf_tx_data,
    bd_cbf_tx_sop,
    bd_cbf_tx_eop,
    bd_cbf_tx_err,
    bd_cbf_tx_empty,
    bd_cbf_tx_class,
    bd_cbf_tx_ts_req,
    bd_cbf_tx_ts_tag,
    bd_llr_tx_ready,
    bd_llr_tx_valid,
    bd_llr_tx_data,
    bd_llr_tx_sop,
    bd_llr_tx_eop,
    bd_llr_tx_err,
    bd_llr_tx_empty,
    bd_llr_tx_class,
    bd_llr_tx_ts_req,
    bd_llr_tx_ts_tag,
    bd_llr_tx_link,
    bd_llr_seq,
    bd_llr_replay,
    bd_llr_abort,
    bd_mtx_tx_ready,
    nack_valid,
    nack_seq,
    nack_event,
    ack_valid,
    ack_seq,
    start_ack_valid,
    start_ack_seq,
    ev_nack_taken,
    ev_replay,
    ev_timeout
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NACKS = BD_LLR_MSGS + 1;
  localparam integer Q_W = BD_WORDS_W + 3 * BD_LLR_SEGS + BD_LLR_EMPTY_BUS_W + BD_LLR_CLASS_BUS_W
      + BD_LLR_SEGS + BD_LLR_TAG_BUS_W + BD_LLR_SEQ_BUS_W + BD_LLR_REPLAY_BUS_W + 1;
  localparam [BD_LLR_START_CNT_W-1:0] STARTS_NONE = 0;
  localparam [BD_LLR_START_CNT_W-1:0] STARTS_BOTH = BD_LLR_STARTS[BD_LLR_START_CNT_W-1:0];
  localparam [BD_LLR_QCNT_W:0] QUEUE_LAST = BD_LLR_QUEUE_DEPTH[BD_LLR_QCNT_W:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire retry_on;
  input wire link_ok;
  input wire session_up;
  input wire session_start;
  input wire session_drop;
  input wire [BD_LLR_TIMEOUT_W-1:0] cfg_llr_replay_timeout;
  input wire tx_valid;
  input wire tx_ready;
  input wire [BD_LLR_SEGS-1:0] tx_sop;
  input wire [BD_LLR_SEGS-1:0] tx_eop;
  input wire bd_cbf_tx_valid;
  input wire [BD_WORDS_W-1:0] bd_cbf_tx_data;
  input wire [BD_LLR_SEGS-1:0] bd_cbf_tx_sop;
  input wire [BD_LLR_SEGS-1:0] bd_cbf_tx_eop;
  input wire [BD_LLR_SEGS-1:0] bd_cbf_tx_err;
  input wire [BD_LLR_EMPTY_BUS_W-1:0] bd_cbf_tx_empty;
  input wire [BD_LLR_CLASS_BUS_W-1:0] bd_cbf_tx_class;
  input wire [BD_LLR_SEGS-1:0] bd_cbf_tx_ts_req;
  input wire [BD_LLR_TAG_BUS_W-1:0] bd_cbf_tx_ts_tag;
  output reg bd_llr_tx_ready;
  output wire bd_llr_tx_valid;
  output wire [BD_WORDS_W-1:0] bd_llr_tx_data;
  output wire [BD_LLR_SEGS-1:0] bd_llr_tx_sop;
  output wire [BD_LLR_SEGS-1:0] bd_llr_tx_eop;
  output wire [BD_LLR_SEGS-1:0] bd_llr_tx_err;
  output wire [BD_LLR_EMPTY_BUS_W-1:0] bd_llr_tx_empty;
  output wire [BD_LLR_CLASS_BUS_W-1:0] bd_llr_tx_class;
  output wire [BD_LLR_SEGS-1:0] bd_llr_tx_ts_req;
  output wire [BD_LLR_TAG_BUS_W-1:0] bd_llr_tx_ts_tag;
  output wire bd_llr_tx_link;
  output wire [BD_LLR_SEQ_BUS_W-1:0] bd_llr_seq;
  output wire [BD_LLR_REPLAY_BUS_W-1:0] bd_llr_replay;
  output reg bd_llr_abort;
  input wire bd_mtx_tx_ready;
  input wire [NACKS-1:0] nack_valid;
  input wire [NACKS*BD_SEQ_W-1:0] nack_seq;
  input wire [NACKS*BD_MSG_EVENT_W-1:0] nack_event;
  input wire [BD_LLR_MSGS-1:0] ack_valid;
  input wire [BD_LLR_MSGS*BD_SEQ_W-1:0] ack_seq;
  input wire start_ack_valid;
  input wire [BD_SEQ_W-1:0] start_ack_seq;
  output reg ev_nack_taken;
  output reg ev_replay;
  output reg ev_timeout;

  // Sender state
  reg [BD_SEQ_W-1:0] seq_next;
  reg [BD_SEQ_W-1:0] seq_acked;
  reg [BD_LLR_PTR_W-1:0] write_ptr;
  reg [BD_LLR_PTR_W-1:0] tail_ptr;
  reg [BD_MSG_EVENT_W-1:0] last_event;
  reg last_known;
  reg [BD_LLR_TIMEOUT_W-1:0] timeout_count;
  reg client_open;
  reg line_open;

  wire live = retry_on && session_up;
  wire hold = retry_on && !session_up;

  // Client beat
  wire accept = bd_cbf_tx_valid && bd_llr_tx_ready;

  // Client frame position at the hand-over, one cycle ahead of the credit unit
  // output. With retry off, the frame open when the link falls may be finished,
  // and ready falls in the cycle after its last beat is handed over. A beat that
  // ends that frame can start the next, so the frame position alone would keep
  // ready up for the whole drop.
  reg hand_open;
  reg finish_open;
  wire hand = tx_valid && tx_ready;
  wire hand_open_next = hand ? bd_llr_open_after(hand_open, tx_sop, tx_eop) : hand_open;
  wire finish_open_next = link_ok ? hand_open_next : (finish_open && !(hand && (|tx_eop)));

  // Link state behind the ready of this cycle, carried with each beat to the
  // MAC. The credit unit output register loads whenever ready is up, so the
  // flag of the beat it holds is loaded alongside.
  reg ready_link;
  reg cbf_link;

  // Segments of a client frame whose head was discarded at a drop stay discarded
  // up to its end, even when the session is back up by then
  reg client_drop;
  reg [BD_LLR_SEGS-1:0] drop_mask;
  reg drop_seen;
  integer d;

  always @(*) begin
    drop_seen = !client_drop;
    for (d = 0; d < BD_LLR_SEGS; d = d + 1) begin
      drop_mask[d] = !drop_seen;
      if (bd_cbf_tx_eop[d]) drop_seen = 1'b1;
    end
  end

  wire [BD_LLR_SEGS-1:0] in_frame = bd_llr_frame_segs(
      client_open, bd_cbf_tx_sop, bd_cbf_tx_eop
  ) & ~drop_mask;
  wire [BD_LLR_SEGS-1:0] in_eop = bd_cbf_tx_eop & in_frame;
  wire in_has_frame = (in_frame != {BD_LLR_SEGS{1'b0}});
  wire client_open_next = accept ? bd_llr_open_after(
      client_open, bd_cbf_tx_sop, bd_cbf_tx_eop
  ) : client_open;

  // Number the starts of the beat
  reg [BD_LLR_SEG_W-1:0] start_seg[0:1];
  reg [BD_LLR_START_CNT_W-1:0] start_count;
  integer s;

  always @(*) begin
    start_seg[0] = {BD_LLR_SEG_W{1'b0}};
    start_seg[1] = {BD_LLR_SEG_W{1'b0}};
    start_count  = STARTS_NONE;
    for (s = BD_LLR_SEGS - 1; s >= 0; s = s - 1) begin
      if (bd_cbf_tx_sop[s]) begin
        start_seg[1] = start_seg[0];
        start_seg[0] = s[BD_LLR_SEG_W-1:0];
      end
    end
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      if (bd_cbf_tx_sop[s] && start_count != STARTS_BOTH) start_count = start_count + 1'b1;
    end
  end

  wire take_live = accept && in_has_frame && !hold;
  wire client_drop_next = (hold || session_drop) ? client_open_next
                        : accept ? (client_drop && !drop_seen) : client_drop;
  wire store_live = take_live && retry_on;
  wire [BD_LLR_CNT_AW-1:0] seq_next_1 = seq_next[BD_LLR_CNT_AW-1:0] + 1'b1;
  wire [BD_SEQ_W-1:0] seq_after = take_live ? seq_next + {{(BD_SEQ_W - BD_LLR_START_CNT_W) {1'b0}}, start_count} : seq_next;
  wire [BD_LLR_SEQ_BUS_W-1:0] live_seq = bd_llr_seq_expand(bd_cbf_tx_sop, seq_next);
  wire [BD_LLR_PTR_W-1:0] write_ptr_after = write_ptr + {{(BD_LLR_PTR_W - 1) {1'b0}}, store_live};

  // NACK and ACK of this cycle that the sender takes
  wire [BD_SEQ_W-1:0] window_used = seq_next - seq_acked;
  // The checkers and the proof read the pick by this name
  // verilator lint_off UNUSEDSIGNAL
  wire [NACKS-1:0] nack_newest;
  // verilator lint_on UNUSEDSIGNAL
  wire nack_take;
  wire nack_ok;
  wire [BD_LLR_CNT_AW-1:0] nack_pick_seq;
  wire [BD_MSG_EVENT_W-1:0] nack_pick_event;
  wire ack_move;
  wire [BD_SEQ_W-1:0] ack_pick;

  bd_llr_take u_take (
      .live           (live),
      .seq_acked      (seq_acked),
      .window_used    (window_used),
      .last_event     (last_event),
      .last_known     (last_known),
      .nack_valid     (nack_valid),
      .nack_seq       (nack_seq),
      .nack_event     (nack_event),
      .ack_valid      (ack_valid),
      .ack_seq        (ack_seq),
      .start_ack_valid(start_ack_valid),
      .start_ack_seq  (start_ack_seq),
      .nack_newest    (nack_newest),
      .nack_take      (nack_take),
      .nack_ok        (nack_ok),
      .nack_pick_seq  (nack_pick_seq),
      .nack_pick_event(nack_pick_event),
      .ack_move       (ack_move),
      .ack_pick       (ack_pick)
  );

  // Replay from A when nothing is acknowledged for the timeout
  wire outstanding = (seq_next != seq_acked);
  wire timeout_fire = live && outstanding && (timeout_count >= cfg_llr_replay_timeout);
  wire trigger = nack_ok || timeout_fire;
  wire [BD_LLR_CNT_AW-1:0] replay_seq = nack_ok ? nack_pick_seq : seq_acked[BD_LLR_CNT_AW-1:0];

  // Sequence table, one bank per low sequence bit
  reg [BD_LLR_STARTS-1:0] table_wr_en;
  reg [BD_LLR_TAB_AW-1:0] table_wr_addr[0:1];
  reg [BD_LLR_TAB_W-1:0] table_wr_data[0:1];
  reg [BD_LLR_STARTS-1:0] table_rd_en;
  reg [BD_LLR_TAB_AW-1:0] table_rd_addr[0:1];
  wire [BD_LLR_TAB_W-1:0] table_rd_data[0:1];
  integer b;

  // Tail reads follow A; a replay start read of the same bank goes first
  reg [BD_SEQ_W-1:0] tail_seq;
  reg tail_read;
  reg tail_read_bank;
  reg tail_read_empty;
  reg [BD_LLR_PTR_W-1:0] tail_read_ptr;
  wire tail_pending = live && (seq_acked != tail_seq);
  wire tail_go = tail_pending && !(trigger && (replay_seq[0] == seq_acked[0]));

  always @(*) begin
    for (b = 0; b < BD_LLR_STARTS; b = b + 1) begin
      // Two starts of one beat take consecutive numbers, so they fall in different banks
      if (seq_next[0] == b[0]) begin
        table_wr_en[b]   = store_live && (start_count != STARTS_NONE);
        table_wr_addr[b] = seq_next[1+:BD_LLR_TAB_AW];
        table_wr_data[b] = {write_ptr, start_seg[0]};
      end else begin
        table_wr_en[b]   = store_live && (start_count == STARTS_BOTH);
        table_wr_addr[b] = seq_next_1[1+:BD_LLR_TAB_AW];
        table_wr_data[b] = {write_ptr, start_seg[1]};
      end
      if (trigger && (replay_seq[0] == b[0])) begin
        table_rd_en[b]   = 1'b1;
        table_rd_addr[b] = replay_seq[1+:BD_LLR_TAB_AW];
      end else begin
        table_rd_en[b]   = tail_go && (seq_acked[0] == b[0]);
        table_rd_addr[b] = seq_acked[1+:BD_LLR_TAB_AW];
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_table
      bd_ram_1r1w #(
          .DEPTH(BD_LLR_TAB_DEPTH),
          .WIDTH(BD_LLR_TAB_W)
      ) u_table (
          .clk    (clk),
          .wr_en  (table_wr_en[bank]),
          .wr_addr(table_wr_addr[bank]),
          .wr_data(table_wr_data[bank]),
          .rd_en  (table_rd_en[bank]),
          .rd_addr(table_rd_addr[bank]),
          .rd_data(table_rd_data[bank])
      );
    end
  endgenerate

  // Replay control
  reg replay_table;
  reg replay_table_bank;
  reg replay_run;
  reg [BD_LLR_PTR_W-1:0] read_ptr;
  reg arrive;
  reg [BD_LLR_SEG_W-1:0] arrive_seg;
  wire [BD_LLR_QCNT_W-1:0] queue_count;
  wire queue_head;
  wire take = queue_head && bd_mtx_tx_ready;

  wire [BD_LLR_TAB_W-1:0] replay_entry = table_rd_data[replay_table_bank];
  wire [BD_LLR_PTR_W-1:0] replay_first = replay_entry[BD_LLR_SEG_W+:BD_LLR_PTR_W];
  wire arrive_push = arrive && !trigger && live;
  wire live_push = take_live && !trigger;
  wire [BD_LLR_QCNT_W:0] queue_after = {1'b0, queue_count} - {{BD_LLR_QCNT_W{1'b0}}, take} +
      {{BD_LLR_QCNT_W{1'b0}}, arrive_push} + {{BD_LLR_QCNT_W{1'b0}}, live_push};
  wire read_room = (queue_after <= QUEUE_LAST);
  wire read_go = live && !trigger && (replay_table || (replay_run && read_room));
  wire [BD_LLR_PTR_W-1:0] read_addr = replay_table ? replay_first : read_ptr;
  wire [BD_LLR_PTR_W-1:0] read_addr_1 = read_addr + {{(BD_LLR_PTR_W - 1) {1'b0}}, 1'b1};
  wire read_more = (read_addr_1 != write_ptr);
  wire run_next = trigger ? 1'b0 : read_go ? read_more : (replay_run && live);

  // Replay buffer
  wire [BD_LLR_RAM_W-1:0] ram_wr_data = {
    seq_next,
    bd_cbf_tx_ts_tag,
    bd_cbf_tx_ts_req,
    bd_cbf_tx_class,
    bd_cbf_tx_empty,
    bd_cbf_tx_err,
    in_eop,
    bd_cbf_tx_sop,
    bd_cbf_tx_data
  };
  wire [BD_LLR_RAM_W-1:0] ram_rd_data;

  bd_ram_1p #(
      .DEPTH(BD_LLR_BUF_DEPTH),
      .WIDTH(BD_LLR_RAM_W)
  ) u_buffer (
      .clk    (clk),
      .en     (store_live || read_go),
      .wr_en  (store_live),
      .addr   (store_live ? write_ptr[BD_LLR_BUF_AW-1:0] : read_addr[BD_LLR_BUF_AW-1:0]),
      .wr_data(ram_wr_data),
      .rd_data(ram_rd_data)
  );

  // Unpack a replayed beat and mask the segments ahead of the replayed frame
  wire [BD_WORDS_W-1:0] rp_data = ram_rd_data[0+:BD_WORDS_W];
  wire [BD_LLR_SEGS-1:0] rp_sop_all = ram_rd_data[BD_WORDS_W+:BD_LLR_SEGS];
  wire [BD_LLR_SEGS-1:0] rp_eop_all = ram_rd_data[BD_WORDS_W+BD_LLR_SEGS+:BD_LLR_SEGS];
  wire [BD_LLR_SEGS-1:0] rp_err = ram_rd_data[BD_WORDS_W+2*BD_LLR_SEGS+:BD_LLR_SEGS];
  wire [BD_LLR_EMPTY_BUS_W-1:0] rp_empty = ram_rd_data[BD_WORDS_W+3*BD_LLR_SEGS+:BD_LLR_EMPTY_BUS_W];
  wire [BD_LLR_CLASS_BUS_W-1:0] rp_class =
      ram_rd_data[BD_WORDS_W+3*BD_LLR_SEGS+BD_LLR_EMPTY_BUS_W+:BD_LLR_CLASS_BUS_W];
  wire [BD_LLR_SEGS-1:0] rp_ts_req =
      ram_rd_data[BD_WORDS_W+3*BD_LLR_SEGS+BD_LLR_EMPTY_BUS_W+BD_LLR_CLASS_BUS_W+:BD_LLR_SEGS];
  wire [BD_LLR_TAG_BUS_W-1:0] rp_tag = ram_rd_data[BD_LLR_RAM_W-BD_SEQ_W-BD_LLR_TAG_BUS_W+:BD_LLR_TAG_BUS_W];
  wire [BD_SEQ_W-1:0] rp_seq_base = ram_rd_data[BD_LLR_RAM_W-BD_SEQ_W+:BD_SEQ_W];

  reg [BD_LLR_SEGS-1:0] rp_mask;
  always @(*) begin
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) rp_mask[s] = (s >= arrive_seg);
  end

  wire [BD_LLR_SEGS-1:0] rp_sop = rp_sop_all & rp_mask;
  wire [BD_LLR_SEGS-1:0] rp_eop = rp_eop_all & rp_mask;
  wire [BD_LLR_SEQ_BUS_W-1:0] rp_seq = bd_llr_seq_expand(rp_sop_all, rp_seq_base);

  // Replay counts: read for replayed starts, cleared on numbering, set on hand-off
  reg [BD_LLR_SEG_W-1:0] rp_start_seg[0:1];
  always @(*) begin
    rp_start_seg[0] = {BD_LLR_SEG_W{1'b0}};
    rp_start_seg[1] = {BD_LLR_SEG_W{1'b0}};
    for (s = BD_LLR_SEGS - 1; s >= 0; s = s - 1) begin
      if (rp_sop[s]) begin
        rp_start_seg[1] = rp_start_seg[0];
        rp_start_seg[0] = s[BD_LLR_SEG_W-1:0];
      end
    end
  end

  wire [BD_LLR_CNT_AW-1:0] rp_seq_0 = rp_seq[BD_SEQ_W*rp_start_seg[0]+:BD_LLR_CNT_AW];
  wire [BD_LLR_CNT_AW-1:0] rp_seq_1 = rp_seq[BD_SEQ_W*rp_start_seg[1]+:BD_LLR_CNT_AW];
  wire [2*BD_REPLAY_W-1:0] rp_count;

  reg [BD_LLR_REPLAY_BUS_W-1:0] rp_replay;
  always @(*) begin
    rp_replay = {BD_LLR_REPLAY_BUS_W{1'b0}};
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      if (rp_sop[s]) begin
        rp_replay[BD_REPLAY_W*s+:BD_REPLAY_W] = (s[BD_LLR_SEG_W-1:0] == rp_start_seg[0])
            ? rp_count[0+:BD_REPLAY_W] : rp_count[BD_REPLAY_W+:BD_REPLAY_W];
      end
    end
  end

  // Hand-off to the MAC
  wire [Q_W-1:0] head;
  wire [BD_LLR_SEGS-1:0] head_sop = head[BD_WORDS_W+:BD_LLR_SEGS];
  wire [BD_LLR_SEGS-1:0] head_eop = head[BD_WORDS_W+BD_LLR_SEGS+:BD_LLR_SEGS];
  wire [BD_LLR_SEQ_BUS_W-1:0] head_seq = head[Q_W-1-BD_LLR_REPLAY_BUS_W-BD_LLR_SEQ_BUS_W+:BD_LLR_SEQ_BUS_W];
  wire [BD_LLR_REPLAY_BUS_W-1:0] head_replay = head[Q_W-1-BD_LLR_REPLAY_BUS_W+:BD_LLR_REPLAY_BUS_W];
  wire head_link = head[Q_W-1];
  reg [BD_LLR_SEG_W-1:0] head_start_seg[0:1];
  reg [BD_LLR_START_CNT_W-1:0] head_start_count;

  always @(*) begin
    head_start_seg[0] = {BD_LLR_SEG_W{1'b0}};
    head_start_seg[1] = {BD_LLR_SEG_W{1'b0}};
    head_start_count  = STARTS_NONE;
    for (s = BD_LLR_SEGS - 1; s >= 0; s = s - 1) begin
      if (head_sop[s]) begin
        head_start_seg[1] = head_start_seg[0];
        head_start_seg[0] = s[BD_LLR_SEG_W-1:0];
      end
    end
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      if (head_sop[s] && head_start_count != STARTS_BOTH)
        head_start_count = head_start_count + 1'b1;
    end
  end

  wire [BD_LLR_CNT_AW-1:0] head_seq_0 = head_seq[BD_SEQ_W*head_start_seg[0]+:BD_LLR_CNT_AW];
  wire [BD_LLR_CNT_AW-1:0] head_seq_1 = head_seq[BD_SEQ_W*head_start_seg[1]+:BD_LLR_CNT_AW];
  wire [BD_REPLAY_W-1:0] head_replay_0 = head_replay[BD_REPLAY_W*head_start_seg[0]+:BD_REPLAY_W];
  wire [BD_REPLAY_W-1:0] head_replay_1 = head_replay[BD_REPLAY_W*head_start_seg[1]+:BD_REPLAY_W];
  wire count_set = take && retry_on;

  bd_llr_cnt u_count (
      .clk(clk),
      .clear_en({
        store_live && (start_count == STARTS_BOTH), store_live && (start_count != STARTS_NONE)
      }),
      .clear_index({seq_next_1, seq_next[0+:BD_LLR_CNT_AW]}),
      .set_en({
        count_set && (head_start_count == STARTS_BOTH),
        count_set && (head_start_count != STARTS_NONE)
      }),
      .set_index({head_seq_1, head_seq_0}),
      .set_value({head_replay_1 + 1'b1, head_replay_0 + 1'b1}),
      .read_index({rp_seq_1, rp_seq_0}),
      .read_value(rp_count)
  );

  // Output queue
  wire [Q_W-1:0] live_entry = {
    cbf_link,
    {BD_LLR_REPLAY_BUS_W{1'b0}},
    live_seq,
    bd_cbf_tx_ts_tag,
    bd_cbf_tx_ts_req & bd_cbf_tx_sop,
    bd_cbf_tx_class,
    bd_cbf_tx_empty,
    bd_cbf_tx_err,
    in_eop,
    bd_cbf_tx_sop,
    bd_cbf_tx_data
  };
  wire [Q_W-1:0] replay_beat = {
    1'b1,
    rp_replay,
    rp_seq,
    rp_tag,
    rp_ts_req & rp_sop,
    rp_class,
    rp_empty,
    rp_err,
    rp_eop,
    rp_sop,
    rp_data
  };
  wire flush = trigger || session_drop;

  bd_llr_txq #(
      .WIDTH(Q_W)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .pop         (take),
      .push_replay (arrive_push),
      .replay_entry(replay_beat),
      .push_live   (live_push),
      .live_entry  (live_entry),
      .head_valid  (queue_head),
      .head_entry  (head),
      .count       (queue_count)
  );

  assign bd_llr_tx_valid = queue_head;
  assign bd_llr_tx_data = head[0+:BD_WORDS_W];
  assign bd_llr_tx_sop = head_sop;
  assign bd_llr_tx_eop = head_eop;
  assign bd_llr_tx_err = head[BD_WORDS_W+2*BD_LLR_SEGS+:BD_LLR_SEGS];
  assign bd_llr_tx_empty = head[BD_WORDS_W+3*BD_LLR_SEGS+:BD_LLR_EMPTY_BUS_W];
  assign bd_llr_tx_class = head[BD_WORDS_W+3*BD_LLR_SEGS+BD_LLR_EMPTY_BUS_W+:BD_LLR_CLASS_BUS_W];
  assign bd_llr_tx_ts_req =
      head[BD_WORDS_W+3*BD_LLR_SEGS+BD_LLR_EMPTY_BUS_W+BD_LLR_CLASS_BUS_W+:BD_LLR_SEGS];
  assign bd_llr_tx_ts_tag = head[BD_WORDS_W+4*BD_LLR_SEGS+BD_LLR_EMPTY_BUS_W+BD_LLR_CLASS_BUS_W+:
                                 BD_LLR_TAG_BUS_W];
  assign bd_llr_seq = head_seq;
  assign bd_llr_replay = head_replay;

  // With retry on, the MAC judges a beat by the link as it takes it, because a
  // link fall ends the session and flushes the queue
  assign bd_llr_tx_link = retry_on ? link_ok : head_link;

  // Frame open toward the MAC, closed by ABORT on a replay or a drop
  wire line_open_taken = take ? bd_llr_open_after(line_open, head_sop, head_eop) : line_open;

  // Limits for the next cycle. The window and the buffer fill are compared for
  // every number of new starts from the registers alone, so that only a select
  // follows the client beat. Neither sum can wrap, because the window stays
  // within BD_LLR_WINDOW_MAX and the fill within the buffer depth.
  wire [BD_LLR_PTR_W-1:0] buffer_used = write_ptr - tail_ptr;
  reg [BD_LLR_STARTS:0] window_fits;
  integer c;

  always @(*) begin
    for (c = 0; c <= BD_LLR_STARTS; c = c + 1) begin
      window_fits[c] = (window_used <= BD_LLR_WINDOW_READY - c[BD_SEQ_W-1:0]);
    end
  end

  wire window_room = take_live ? window_fits[start_count] : window_fits[0];
  wire buffer_room = store_live ? (buffer_used < BD_LLR_BUF_DEPTH[BD_LLR_PTR_W-1:0] - 1'b1) :
      (buffer_used < BD_LLR_BUF_DEPTH[BD_LLR_PTR_W-1:0]);
  wire queue_room = ({1'b0, queue_after} + {{(BD_LLR_QCNT_W + 1) {1'b0}}, read_go} <= {1'b0, QUEUE_LAST});
  reg ready_next;

  always @(*) begin
    if (!retry_on) ready_next = (queue_after <= QUEUE_LAST) && (link_ok || finish_open_next);
    else if (!session_up || session_drop) ready_next = 1'b0;
    else
      ready_next = !trigger && !replay_table && !run_next && window_room && buffer_room && queue_room;
  end

  // Sequential state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_llr_tx_ready <= 1'b0;
      seq_next <= {BD_SEQ_W{1'b0}};
      seq_acked <= {BD_SEQ_W{1'b0}};
      write_ptr <= {BD_LLR_PTR_W{1'b0}};
      tail_ptr <= {BD_LLR_PTR_W{1'b0}};
      tail_seq <= {BD_SEQ_W{1'b0}};
      tail_read <= 1'b0;
      tail_read_bank <= 1'b0;
      tail_read_empty <= 1'b0;
      tail_read_ptr <= {BD_LLR_PTR_W{1'b0}};
      last_event <= {BD_MSG_EVENT_W{1'b0}};
      last_known <= 1'b0;
      timeout_count <= {BD_LLR_TIMEOUT_W{1'b0}};
      client_open <= 1'b0;
      client_drop <= 1'b0;
      hand_open <= 1'b0;
      finish_open <= 1'b0;
      ready_link <= 1'b0;
      cbf_link <= 1'b0;
      line_open <= 1'b0;
      replay_table <= 1'b0;
      replay_table_bank <= 1'b0;
      replay_run <= 1'b0;
      read_ptr <= {BD_LLR_PTR_W{1'b0}};
      arrive <= 1'b0;
      arrive_seg <= {BD_LLR_SEG_W{1'b0}};
      bd_llr_abort <= 1'b0;
      ev_nack_taken <= 1'b0;
      ev_replay <= 1'b0;
      ev_timeout <= 1'b0;
    end else begin
      bd_llr_tx_ready <= ready_next;
      client_open <= client_open_next;
      client_drop <= client_drop_next;
      hand_open <= hand_open_next;
      finish_open <= finish_open_next;
      ready_link <= link_ok;
      if (bd_llr_tx_ready) cbf_link <= ready_link;
      seq_next  <= seq_after;
      write_ptr <= write_ptr_after;

      // ACK and timeout
      if (ack_move) seq_acked <= ack_pick;
      if (!live || !outstanding || ack_move || trigger) timeout_count <= {BD_LLR_TIMEOUT_W{1'b0}};
      else timeout_count <= timeout_count + 1'b1;

      // Buffer tail from the table entry of A
      tail_read <= tail_go;
      if (tail_go) begin
        tail_seq <= seq_acked;
        tail_read_bank <= seq_acked[0];
        tail_read_empty <= (seq_acked == seq_next);
        tail_read_ptr <= write_ptr;
      end
      if (tail_read) begin
        tail_ptr <= tail_read_empty ? tail_read_ptr
                                    : table_rd_data[tail_read_bank][BD_LLR_SEG_W+:BD_LLR_PTR_W];
      end

      // Replay start and reads
      if (nack_take) begin
        last_event <= nack_pick_event;
        last_known <= 1'b1;
      end
      replay_table <= trigger;
      if (trigger) replay_table_bank <= replay_seq[0];
      replay_run <= run_next;
      if (read_go) read_ptr <= read_addr_1;
      arrive <= read_go;
      arrive_seg <= replay_table ? replay_entry[0+:BD_LLR_SEG_W] : {BD_LLR_SEG_W{1'b0}};

      // End the open frame on the line
      bd_llr_abort <= flush && line_open_taken && (retry_on || session_drop);
      line_open <= flush ? 1'b0 : line_open_taken;

      ev_nack_taken <= nack_ok;
      ev_replay <= trigger;
      ev_timeout <= timeout_fire && !nack_ok;

      // A new session starts empty, and a drop forgets everything
      if (session_start || session_drop) begin
        seq_next <= {BD_SEQ_W{1'b0}};
        seq_acked <= {BD_SEQ_W{1'b0}};
        tail_seq <= {BD_SEQ_W{1'b0}};
        tail_ptr <= write_ptr_after;
        tail_read <= 1'b0;
        last_known <= 1'b0;
        replay_table <= 1'b0;
        replay_run <= 1'b0;
        arrive <= 1'b0;
      end
    end
  end

endmodule
