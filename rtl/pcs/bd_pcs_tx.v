// PCS transmit path

module bd_pcs_tx (
    clk,
    rst_n,
    bd_lane_req,
    bd_lane_req_reseed,
    bd_mtx_beat,
    bd_mtx_beat_ctrl,
    bd_mtx_beat_mark,
    msg_valid,
    msg_data,
    msg_urgent,
    msg_nack,
    msg_ack,
    bd_mtx_slot_owed,
    bd_cdc_local_fault,
    bd_cdc_remote_fault,
    cfg_fault_en,
    bd_pcs_req,
    bd_pcs_slot_req,
    bd_pcs_slot_notice,
    bd_pcs_msg_ready,
    bd_pcs_msg_wait,
    bd_pcs_tx_beat,
    bd_pcs_tx_beat_mark,
    bd_pcs_ev_msg_sent,
    bd_pcs_ev_cut
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_pcs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer BLOCKS = BD_BLOCKS_PER_BEAT;
  localparam integer WORD_W = BD_WORD_W;
  localparam integer QPTR_W = BD_PCS_MSGQ_PTR_W;
  localparam integer QCNT_W = BD_PCS_MSGQ_CNT_W;
  localparam integer NACK_CNT_W = BD_PCS_NACK_CNT_W;
  localparam integer PLACED_W = BD_PCS_PLACED_W;
  localparam integer NACK_PLACED_W = BD_PCS_NACK_PLACED_W;
  localparam integer NOTICE_W = BD_PCS_NOTICE_CNT_W;
  localparam [NOTICE_W-1:0] NOTICE_LAST = 1;
  localparam [QPTR_W-1:0] QUEUE_SECOND = 1;
  localparam [QPTR_W-1:0] QUEUE_THIRD = 2;
  localparam [PLACED_W-1:0] PLACED_NONE = 0;
  localparam [PLACED_W-1:0] PLACED_ONE = 1;
  localparam [PLACED_W-1:0] PLACED_TWO = 2;
  localparam [WORD_W-1:0] IDLE_WORD = {{(WORD_W - BD_PCS_TYPE_W) {1'b0}}, BD_T_IDLE};
  localparam [WORD_W-1:0] ERROR_WORD = {{(WORD_W - BD_PCS_TYPE_W) {1'b0}}, BD_T_ERROR};
  localparam [WORD_W-1:0] FAULT_WORD = {
    {(WORD_W - BD_PCS_FAULT_CODE_LSB - BD_PCS_FAULT_CODE_W) {1'b0}},
    BD_FAULT_REMOTE,
    {(BD_PCS_FAULT_CODE_LSB - BD_PCS_TYPE_W) {1'b0}},
    BD_T_FAULT
  };

  input wire clk;
  input wire rst_n;

  // beat requests and MAC beats
  input wire bd_lane_req;
  input wire bd_lane_req_reseed;
  input wire [BD_WORDS_W-1:0] bd_mtx_beat;
  input wire [WORDS-1:0] bd_mtx_beat_ctrl;
  input wire [BLOCKS-1:0] bd_mtx_beat_mark;

  // messages from retry
  input wire msg_valid;
  input wire [BD_MSG_W-1:0] msg_data;
  input wire msg_urgent;
  input wire msg_nack;
  input wire [BD_SEQ_W-1:0] msg_ack;
  input wire bd_mtx_slot_owed;

  // fault state
  input wire bd_cdc_local_fault;
  input wire bd_cdc_remote_fault;
  input wire cfg_fault_en;

  // requests to the MAC, message handshake
  output reg bd_pcs_req;
  output reg bd_pcs_slot_req;
  output reg bd_pcs_slot_notice;
  output wire bd_pcs_msg_ready;
  output reg bd_pcs_msg_wait;

  // coded beat to the lanes
  output reg [BD_BEAT_W-1:0] bd_pcs_tx_beat;
  output reg [BLOCKS-1:0] bd_pcs_tx_beat_mark;
  output reg [PLACED_W-1:0] bd_pcs_ev_msg_sent;
  output reg bd_pcs_ev_cut;

  // Fault words in place of the stream
  wire fault_local_now = cfg_fault_en && bd_cdc_local_fault;
  wire fault_remote_now = cfg_fault_en && bd_cdc_remote_fault && !bd_cdc_local_fault;

  // Request pass-through and beat timing. A beat that goes out as fault or
  // IDLE words is not asked of the MAC, which keeps its frames until the fault
  // ends rather than losing them uncounted. The choice is made with the
  // request and travels with it to the fill.
  reg  req_s0;
  reg  req_d1;
  reg  req_d2;
  reg  reseed_s0;
  reg  reseed_d1;
  reg  reseed_d2;
  reg  local_s0;
  reg  local_d1;
  reg  local_d2;
  reg  remote_s0;
  reg  remote_d1;
  reg  remote_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_pcs_req <= 1'b0;
      req_s0 <= 1'b0;
      reseed_s0 <= 1'b0;
      req_d1 <= 1'b0;
      req_d2 <= 1'b0;
      reseed_d1 <= 1'b0;
      reseed_d2 <= 1'b0;
      local_s0 <= 1'b0;
      local_d1 <= 1'b0;
      local_d2 <= 1'b0;
      remote_s0 <= 1'b0;
      remote_d1 <= 1'b0;
      remote_d2 <= 1'b0;
    end else begin
      bd_pcs_req <= bd_lane_req && !fault_local_now && !fault_remote_now;
      req_s0 <= bd_lane_req;
      reseed_s0 <= bd_lane_req && bd_lane_req_reseed;
      req_d1 <= req_s0;
      req_d2 <= req_d1;
      reseed_d1 <= reseed_s0;
      reseed_d2 <= reseed_d1;
      local_s0 <= fault_local_now;
      local_d1 <= local_s0;
      local_d2 <= local_d1;
      remote_s0 <= fault_remote_now;
      remote_d1 <= remote_s0;
      remote_d2 <= remote_d1;
    end
  end

  // Message queue
  reg [WORD_W-1:0] queue_word[0:BD_PCS_MSGQ_DEPTH-1];
  reg [BD_PCS_MSGQ_DEPTH-1:0] queue_credit;
  reg [QPTR_W-1:0] queue_rd;
  reg [QPTR_W-1:0] queue_wr;
  reg [QCNT_W-1:0] queue_count;
  reg nack_pend_valid;
  reg nack_pend_urgent;
  reg [WORD_W-1:0] nack_pend_word;
  reg [WORD_W-1:0] nack_word;
  reg [NACK_CNT_W-1:0] nack_left;
  reg [NOTICE_W-1:0] notice_left;
  reg urgent_wait;

  // Link drop as the retry unit sees it
  wire link_down = bd_cdc_local_fault || bd_cdc_remote_fault;

  wire accept = msg_valid && bd_pcs_msg_ready;
  wire [WORD_W-1:0] accept_word = bd_pcs_msg_word(msg_data);
  wire queue_full = (queue_count == BD_PCS_MSGQ_DEPTH[QCNT_W-1:0]);
  wire [WORD_W-1:0] queue_head = queue_word[queue_rd];
  wire [WORD_W-1:0] queue_second = queue_word[queue_rd+QUEUE_SECOND];
  wire [WORD_W-1:0] queue_third = queue_word[queue_rd+QUEUE_THIRD];
  wire credit_queued = |queue_credit;
  wire msg_credit = (msg_data[BD_PCS_KIND_LSB+:BD_PCS_KIND_W] == BD_MSG_ACK_CREDIT);

  // A credit count forces no slot while the MAC still owes slot words, so the
  // slots it forces never outrun what the IDLE words pay back
  wire slot_asked = msg_urgent && !(msg_credit && bd_mtx_slot_owed);

  // A resent NACK comes without the urgent flag. Its notice starts only while
  // fewer than 16 slot words are owed, so resends on a one-way link cannot
  // drive the slot debt up, and a new NACK may replace it while it waits.
  wire notice_begin = (nack_left == {NACK_CNT_W{1'b0}}) && nack_pend_valid && !link_down &&
      !bd_pcs_slot_notice && (nack_pend_urgent || !bd_mtx_slot_owed);

  // Start the copies once the MAC has had its notice. The NACK that waits then
  // is the one sent, so a newer one taken during the notice replaces the older.
  wire nack_start = (notice_left == NOTICE_LAST);
  wire [NOTICE_W-1:0] notice_next = notice_begin ? BD_PCS_NACK_NOTICE[NOTICE_W-1:0] :
      (bd_pcs_slot_notice ? notice_left - 1'b1 : {NOTICE_W{1'b0}});

  // A NACK never waits behind the queue, which can stay full for a long time
  // when frames leave no IDLE words. An ACK_CREDIT waits in the retry unit
  // while another one is queued, so the ACK and count it carries are taken
  // when it can leave soon. It is taken anyway when it asked for a slot in the
  // cycle before, or while a slot beat is on its way, which then carries it.
  // The registered flags keep the retry unit's urgency compare off the ready
  // path.
  reg urgent_seen;
  reg urgent_pend;
  wire slot_coming = bd_pcs_slot_req || urgent_wait || urgent_pend;
  // Nothing is taken while the link is down, because the queue is emptied then
  assign bd_pcs_msg_ready = !link_down && (msg_nack ? (!nack_pend_valid || !nack_pend_urgent) :
      !queue_full && (!msg_credit || !credit_queued || urgent_seen || slot_coming));

  // Place messages into free words
  wire fault_local = local_d2;
  wire fault_remote = remote_d2;
  wire fault_beat = req_d2 && (fault_local || fault_remote);

  reg [BD_WORDS_W-1:0] fill_words;
  reg [WORDS-1:0] fill_ctrl;
  reg [WORDS-1:0] free;
  reg [NACK_PLACED_W-1:0] nack_placed;
  reg [PLACED_W-1:0] msg_placed;
  wire nack_first = (nack_left == BD_NACK_COPIES[NACK_CNT_W-1:0]);
  wire [PLACED_W-1:0] place_max = nack_first ? BD_PCS_PLACE_NACK : BD_PCS_PLACE_MAX;
  reg [BD_PCS_TYPE_W-1:0] fill_type;
  integer w;
  integer q;
  integer k;

  // Find the frame edges of the MAC beat
  reg [WORDS-1:0] frame_start;
  reg [WORDS-1:0] frame_close;
  reg [BD_PCS_TYPE_W-1:0] edge_type;
  integer x;

  always @(*) begin
    for (x = 0; x < WORDS; x = x + 1) begin
      edge_type = bd_mtx_beat[WORD_W*x+:BD_PCS_TYPE_W];
      frame_start[x] = bd_mtx_beat_ctrl[x] && (edge_type == BD_T_START);
      frame_close[x] = bd_mtx_beat_ctrl[x] &&
          (edge_type >= BD_T_TERM0 || edge_type == BD_T_ERROR || edge_type == BD_T_ABORT);
    end
  end

  // Mark the rest of a cut frame, its data words up to and with its closing
  // word. Free words are left to the messages, and a START ends the rest.
  reg line_open;
  reg cut_rest;
  wire [WORDS-1:0] frame_edge = frame_start | frame_close;
  wire [WORDS-1:0] edge_before;
  wire [WORDS-1:0] edge_after;
  wire [WORDS-1:0] cut_word;
  genvar v;

  generate
    for (v = 0; v < WORDS; v = v + 1) begin : g_cut
      if (v == 0) begin : g_first
        assign edge_before[v] = 1'b0;
      end else begin : g_later
        assign edge_before[v] = |frame_edge[v-1:0];
      end
      if (v == WORDS - 1) begin : g_last
        assign edge_after[v] = 1'b0;
      end else begin : g_earlier
        assign edge_after[v] = |frame_edge[WORDS-1:v+1];
      end
      assign cut_word[v] = cut_rest && !edge_before[v] && (!bd_mtx_beat_ctrl[v] || frame_close[v]);
    end
  endgenerate

  // Leave the frame open when the last edge of the beat is a START
  wire open_after = (|(frame_start & ~edge_after)) || (line_open && !(|frame_edge));

  // Mark idle and slot words
  always @(*) begin
    for (w = 0; w < WORDS; w = w + 1) begin
      fill_type = bd_mtx_beat[WORD_W*w+:BD_PCS_TYPE_W];
      free[w]   = bd_mtx_beat_ctrl[w] && (fill_type == BD_T_IDLE || fill_type == BD_T_SLOT);
    end
  end

  // Find the blocks whose word 1 is free up to the end of the beat
  reg [BLOCKS-1:0] nack_tail;
  integer t;

  always @(*) begin
    nack_tail[BLOCKS-1] = free[BD_PCS_BLOCK_WORDS*(BLOCKS-1)+BD_PCS_NACK_WORD];
    for (t = BLOCKS - 2; t >= 0; t = t - 1) begin
      nack_tail[t] = free[BD_PCS_BLOCK_WORDS*t+BD_PCS_NACK_WORD] && nack_tail[t+1];
    end
  end

  // Compare the copies left and the queue entries with each block count
  // ahead of the beat, so that the beat only selects among the results
  wire place_on = !fault_local && !fault_remote && !link_down;
  wire [PLACED_W-1:0] msg_limit = ({1'b0, place_max} < queue_count) ? place_max :
      queue_count[PLACED_W-1:0];
  reg [BLOCKS-1:0] nack_room;
  reg [BLOCKS-1:0] msg_room;
  integer r;

  always @(*) begin
    for (r = 0; r < BLOCKS; r = r + 1) begin
      nack_room[r] = (nack_left > r[NACK_CNT_W-1:0]);
      msg_room[r]  = ({1'b0, msg_limit} > r[PLACED_W:0]);
    end
  end

  // Give each block a NACK copy or a queue entry
  // A block takes a copy while copies are left. Every other block with a free
  // word takes the next queue entry while entries are left. The counts are
  // taken over the candidate blocks ahead, which keeps the beat off a chain
  // through the placements.
  reg [BLOCKS-1:0] nack_in;
  reg [BLOCKS-1:0] msg_in;
  reg [BLOCKS*PLACED_W-1:0] msg_at;
  reg [PLACED_W-1:0] nack_before;
  reg [PLACED_W-1:0] msg_before;
  reg nack_cand;
  reg msg_cand;

  always @(*) begin
    nack_before = {PLACED_W{1'b0}};
    msg_before  = {PLACED_W{1'b0}};
    for (q = 0; q < BLOCKS; q = q + 1) begin
      nack_cand = place_on && free[BD_PCS_BLOCK_WORDS*q+BD_PCS_NACK_WORD] &&
          (nack_tail[q] || !nack_first);
      nack_in[q] = nack_cand && nack_room[nack_before];
      nack_before = nack_before + {{(PLACED_W - 1) {1'b0}}, nack_cand};
      msg_cand = place_on && !nack_in[q] && (|free[BD_PCS_BLOCK_WORDS*q+:BD_PCS_BLOCK_WORDS]);
      msg_in[q] = msg_cand && msg_room[msg_before];
      msg_at[PLACED_W*q+:PLACED_W] = msg_before;
      msg_before = msg_before + {{(PLACED_W - 1) {1'b0}}, msg_cand};
    end
  end

  // Count the placements of a beat that leaves
  integer n;

  always @(*) begin
    nack_placed = {NACK_PLACED_W{1'b0}};
    msg_placed  = {PLACED_W{1'b0}};
    if (req_d2) begin
      for (n = 0; n < BLOCKS; n = n + 1) begin
        nack_placed = nack_placed + {{(NACK_PLACED_W - 1) {1'b0}}, nack_in[n]};
        msg_placed  = msg_placed + {{(PLACED_W - 1) {1'b0}}, msg_in[n]};
      end
    end
  end

  // Fill the words
  // A queue entry goes into the first free word of its block. The MAC receiver
  // takes only the first message word of a block, so a block carries one at
  // most. Only two go in a beat that starts a NACK, so the message event fits
  // its two bits.
  reg seen_free;
  reg lead_free;
  integer f;

  always @(*) begin
    fill_words = bd_mtx_beat;
    fill_ctrl  = bd_mtx_beat_ctrl;
    seen_free  = 1'b0;
    lead_free  = 1'b0;

    if (fault_local) begin
      fill_words = {WORDS{FAULT_WORD}};
      fill_ctrl  = {WORDS{1'b1}};
    end else if (fault_remote) begin
      fill_words = {WORDS{IDLE_WORD}};
      fill_ctrl  = {WORDS{1'b1}};
    end else begin
      fill_ctrl = fill_ctrl | cut_word;
      for (f = 0; f < WORDS; f = f + 1) begin
        if (f % BD_PCS_BLOCK_WORDS == 0) seen_free = 1'b0;
        lead_free = free[f] && !seen_free;
        seen_free = seen_free || free[f];

        // Place a NACK copy, a queue entry or an IDLE word
        if (nack_in[f/BD_PCS_BLOCK_WORDS] && (f % BD_PCS_BLOCK_WORDS == BD_PCS_NACK_WORD)) begin
          fill_words[WORD_W*f+:WORD_W] = nack_word;
        end else if (msg_in[f/BD_PCS_BLOCK_WORDS] && lead_free) begin
          case (msg_at[PLACED_W*(f/BD_PCS_BLOCK_WORDS)+:PLACED_W])
            PLACED_NONE: fill_words[WORD_W*f+:WORD_W] = queue_head;
            PLACED_ONE: fill_words[WORD_W*f+:WORD_W] = queue_second;
            default: fill_words[WORD_W*f+:WORD_W] = queue_third;
          endcase
        end else if (free[f] || cut_word[f]) begin
          fill_words[WORD_W*f+:WORD_W] = IDLE_WORD;
        end
      end
    end

    // End the cut frame with an ERROR word in the first beat of the cut. The
    // receiver and the clock crossing keep a frame open through IDLE words,
    // and the crossing through FAULT words as well.
    if (fault_beat && line_open) fill_words[0+:WORD_W] = ERROR_WORD;
  end

  // Cut the frame open on the line when a beat goes out as fault or IDLE
  // words. The MAC still holds the rest of it, which must not follow.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open <= 1'b0;
      cut_rest <= 1'b0;
      bd_pcs_ev_cut <= 1'b0;
    end else begin
      bd_pcs_ev_cut <= fault_beat && line_open;
      if (fault_beat) begin
        line_open <= 1'b0;
        cut_rest  <= cut_rest || line_open;
      end else if (req_d2) begin
        line_open <= open_after;
        cut_rest  <= cut_rest && !(|frame_edge);
      end
    end
  end

  // Update the queue and NACK state
  wire queue_push = accept && !msg_nack;
  wire [QCNT_W-1:0] queue_count_next = queue_count + {{(QCNT_W - 1) {1'b0}}, queue_push} -
      {{(QCNT_W - PLACED_W) {1'b0}}, msg_placed};
  wire [NACK_CNT_W-1:0] nack_left_next = nack_start ? BD_NACK_COPIES[NACK_CNT_W-1:0]
                                                    : nack_left - {{(NACK_CNT_W - NACK_PLACED_W) {1'b0}}, nack_placed};

  // The MAC forms the beat one cycle before the fill sees it, so a slot beat
  // formed now already covers four of the remaining NACK copies
  wire slot_formed = req_d1 && bd_pcs_slot_req;
  wire [NACK_CNT_W-1:0] slot_copies = slot_formed ? BLOCKS[NACK_CNT_W-1:0] : {NACK_CNT_W{1'b0}};

  // Keep an urgent request up until a slot beat has a block without a NACK copy
  wire slot_open = slot_formed && (nack_left_next < BLOCKS[NACK_CNT_W-1:0]);
  wire urgent_next = queue_push && slot_asked && !bd_pcs_slot_req && !urgent_wait;

  // Clear the credit marks of the entries placed
  reg [BD_PCS_MSGQ_DEPTH-1:0] credit_next;
  always @(*) begin
    credit_next = queue_credit;
    if (msg_placed != PLACED_NONE) credit_next[queue_rd] = 1'b0;
    if (msg_placed > PLACED_ONE) credit_next[queue_rd+QUEUE_SECOND] = 1'b0;
    if (msg_placed > PLACED_TWO) credit_next[queue_rd+QUEUE_THIRD] = 1'b0;
    if (queue_push) credit_next[queue_wr] = msg_credit;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd <= {QPTR_W{1'b0}};
      queue_wr <= {QPTR_W{1'b0}};
      queue_count <= {QCNT_W{1'b0}};
      nack_pend_valid <= 1'b0;
      nack_pend_urgent <= 1'b0;
      nack_left <= {NACK_CNT_W{1'b0}};
      notice_left <= {NOTICE_W{1'b0}};
      urgent_wait <= 1'b0;
      urgent_pend <= 1'b0;
      urgent_seen <= 1'b0;
      queue_credit <= {BD_PCS_MSGQ_DEPTH{1'b0}};
      bd_pcs_slot_req <= 1'b0;
      bd_pcs_slot_notice <= 1'b0;
      bd_pcs_msg_wait <= 1'b0;
    end else if (link_down) begin
      // Empty the queue and drop every NACK and slot request at a link drop, so
      // that nothing of the old session is sent when the link returns
      queue_rd <= queue_wr;
      queue_count <= {QCNT_W{1'b0}};
      queue_credit <= {BD_PCS_MSGQ_DEPTH{1'b0}};
      nack_pend_valid <= 1'b0;
      nack_pend_urgent <= 1'b0;
      nack_left <= {NACK_CNT_W{1'b0}};
      notice_left <= {NOTICE_W{1'b0}};
      urgent_wait <= 1'b0;
      urgent_pend <= 1'b0;
      urgent_seen <= 1'b0;
      bd_pcs_slot_req <= 1'b0;
      bd_pcs_slot_notice <= 1'b0;
      bd_pcs_msg_wait <= 1'b0;
    end else begin
      if (queue_push) queue_wr <= queue_wr + 1'b1;
      queue_rd <= queue_rd + msg_placed;
      queue_count <= queue_count_next;

      // Tell the MAC to leave IDLE words for messages
      bd_pcs_msg_wait <= (queue_count_next != {QCNT_W{1'b0}}) || (msg_valid && !msg_nack);
      queue_credit <= credit_next;
      urgent_seen <= msg_valid && slot_asked && !msg_nack && !accept;

      if (accept && msg_nack) begin
        nack_pend_valid  <= 1'b1;
        nack_pend_urgent <= msg_urgent;
      end else if (nack_start) begin
        nack_pend_valid <= 1'b0;
      end
      nack_left <= nack_left_next;

      // Count down the notice ahead of the slot request
      notice_left <= notice_next;
      bd_pcs_slot_notice <= (notice_next != {NOTICE_W{1'b0}});

      // Hold the slot request until the formed beats cover every NACK copy,
      // and after an urgent message until the MAC has formed a slot beat with
      // room for it. A request in a cycle without a beat forms nothing.
      urgent_wait <= urgent_next;
      urgent_pend <= (urgent_pend && !slot_open) || urgent_wait;
      bd_pcs_slot_req <= (nack_left_next > slot_copies) || urgent_wait ||
          (urgent_pend && !slot_open);
    end
  end

  // Recompute the checks with the current ACK
  localparam integer ACK_AT = BD_PCS_MSG_LSB + BD_PCS_ACK_LSB;
  wire [BD_PCS_CHECK_W*BD_PCS_MSGQ_DEPTH-1:0] live_check;
  genvar e;

  generate
    for (e = 0; e < BD_PCS_MSGQ_DEPTH; e = e + 1) begin : g_live
      wire [BD_MSG_W-1:0] live_data = {
        queue_word[e][BD_PCS_CHECK_LSB-1:ACK_AT+BD_SEQ_W],
        msg_ack,
        queue_word[e][ACK_AT-1:BD_PCS_MSG_LSB]
      };
      assign live_check[BD_PCS_CHECK_W*e+:BD_PCS_CHECK_W] = bd_pcs_check(live_data);
    end
  endgenerate

  // Store message words. A queued ACK_CREDIT takes the retry unit's E and a new check in every
  // cycle. The check is made into the queue to keep it off the path that fills the IDLE words.
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < BD_PCS_MSGQ_DEPTH; entry = entry + 1) begin
      if (queue_credit[entry]) begin
        queue_word[entry][ACK_AT+:BD_SEQ_W] <= msg_ack;
        queue_word[entry][BD_PCS_CHECK_LSB+:BD_PCS_CHECK_W] <=
            live_check[BD_PCS_CHECK_W*entry+:BD_PCS_CHECK_W];
      end
    end
    if (queue_push) queue_word[queue_wr] <= accept_word;
    if (accept && msg_nack) nack_pend_word <= accept_word;
    if (nack_start) nack_word <= nack_pend_word;
  end

  // Register the filled beat
  reg                  valid_s1;
  reg                  reseed_s1;
  reg [BD_WORDS_W-1:0] words_s1;
  reg [     WORDS-1:0] ctrl_s1;
  reg [    BLOCKS-1:0] mark_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      reseed_s1 <= 1'b0;
      ctrl_s1 <= {WORDS{1'b0}};
      mark_s1 <= {BLOCKS{1'b0}};
      bd_pcs_ev_msg_sent <= {PLACED_W{1'b0}};
    end else begin
      valid_s1 <= req_d2;
      reseed_s1 <= reseed_d2;
      ctrl_s1 <= fill_ctrl;
      mark_s1 <= bd_mtx_beat_mark;
      bd_pcs_ev_msg_sent <= msg_placed +
          {{(PLACED_W - 1) {1'b0}}, nack_placed != {NACK_PLACED_W{1'b0}} && nack_first};
    end
  end

  always @(posedge clk) begin
    words_s1 <= fill_words;
  end

  // Encode the four blocks
  wire [BD_BEAT_W-1:0] plain_s1;
  genvar b;

  generate
    for (b = 0; b < BLOCKS; b = b + 1) begin : g_enc
      bd_pcs_enc u_enc (
          .words(words_s1[BD_PCS_BLOCK_DATA_W*b+:BD_PCS_BLOCK_DATA_W]),
          .ctrl (ctrl_s1[BD_PCS_BLOCK_WORDS*b+:BD_PCS_BLOCK_WORDS]),
          .block(plain_s1[BD_BLOCK_W*b+:BD_BLOCK_W])
      );
    end
  endgenerate

  // Scramble the block payloads
  reg  [  BD_SCR_W-1:0] scr_state;
  wire [  BD_SCR_W-1:0] scr_used = reseed_s1 ? BD_SCR_SEED : scr_state;
  wire [BD_WORDS_W-1:0] key;
  wire [  BD_SCR_W-1:0] scr_next;
  reg  [ BD_BEAT_W-1:0] scrambled;

  bd_pcs_key u_key (
      .state     (scr_used),
      .key       (key),
      .state_next(scr_next)
  );

  always @(*) begin
    scrambled = plain_s1;
    for (k = 0; k < BLOCKS; k = k + 1) begin
      scrambled[BD_BLOCK_W*k+1+:BD_PCS_BLOCK_DATA_W] = plain_s1[BD_BLOCK_W*k+1+:BD_PCS_BLOCK_DATA_W] ^
          key[BD_PCS_BLOCK_DATA_W*k+:BD_PCS_BLOCK_DATA_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_state <= BD_SCR_SEED;
      bd_pcs_tx_beat_mark <= {BLOCKS{1'b0}};
    end else begin
      if (valid_s1) scr_state <= scr_next;
      bd_pcs_tx_beat_mark <= mark_s1;
    end
  end

  always @(posedge clk) begin
    bd_pcs_tx_beat <= scrambled;
  end

endmodule
