// PCS transmit path

module bd_pcs_tx (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          bd_lane_req,
    input  wire          bd_lane_req_reseed,
    input  wire [1023:0] bd_mtx_beat,
    input  wire [  15:0] bd_mtx_beat_ctrl,
    input  wire [   3:0] bd_mtx_beat_mark,
    input  wire          msg_valid,
    input  wire [  47:0] msg_data,
    input  wire          msg_urgent,
    input  wire          msg_nack,
    input  wire          bd_cdc_local_fault,
    input  wire          bd_cdc_remote_fault,
    input  wire          cfg_fault_en,
    output reg           bd_pcs_req,
    output reg           bd_pcs_slot_req,
    output wire          bd_pcs_msg_ready,
    output reg  [1027:0] bd_pcs_tx_beat,
    output reg  [   3:0] bd_pcs_tx_beat_mark,
    output reg  [   1:0] bd_pcs_ev_msg_sent
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_pcs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer BLOCKS = BD_BLOCKS_PER_BEAT;
  localparam integer QPTR_W = 2;
  localparam integer QCNT_W = 3;
  localparam integer NACK_CNT_W = 6;
  localparam [63:0] IDLE_WORD = {60'd0, BD_T_IDLE};
  localparam [63:0] FAULT_WORD = {48'd0, BD_FAULT_REMOTE, 4'h0, BD_T_FAULT};

  // Request pass-through and beat timing
  reg req_d1;
  reg req_d2;
  reg reseed_s0;
  reg reseed_d1;
  reg reseed_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_pcs_req <= 1'b0;
      reseed_s0 <= 1'b0;
      req_d1 <= 1'b0;
      req_d2 <= 1'b0;
      reseed_d1 <= 1'b0;
      reseed_d2 <= 1'b0;
    end else begin
      bd_pcs_req <= bd_lane_req;
      reseed_s0 <= bd_lane_req && bd_lane_req_reseed;
      req_d1 <= bd_pcs_req;
      req_d2 <= req_d1;
      reseed_d1 <= reseed_s0;
      reseed_d2 <= reseed_d1;
    end
  end

  // Message queue
  reg [63:0] queue_word[0:BD_PCS_MSGQ_DEPTH-1];
  reg [BD_PCS_MSGQ_DEPTH-1:0] queue_credit;
  reg [QPTR_W-1:0] queue_rd;
  reg [QPTR_W-1:0] queue_wr;
  reg [QCNT_W-1:0] queue_count;
  reg nack_pend_valid;
  reg [63:0] nack_pend_word;
  reg [63:0] nack_word;
  reg [NACK_CNT_W-1:0] nack_left;
  reg urgent_wait;

  wire accept = msg_valid && bd_pcs_msg_ready;
  wire [63:0] accept_word = bd_pcs_msg_word(msg_data);
  wire queue_full = (queue_count == BD_PCS_MSGQ_DEPTH[QCNT_W-1:0]);
  wire [63:0] queue_head = queue_word[queue_rd];
  wire [63:0] queue_second = queue_word[queue_rd+2'd1];
  wire [63:0] queue_third = queue_word[queue_rd+2'd2];
  wire credit_queued = |queue_credit;
  wire msg_credit = (msg_data[3:0] == BD_MSG_ACK_CREDIT);
  wire nack_start = (nack_left == {NACK_CNT_W{1'b0}}) && nack_pend_valid;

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
  assign bd_pcs_msg_ready = msg_nack ? !nack_pend_valid :
      !queue_full && (!msg_credit || !credit_queued || urgent_seen || slot_coming);

  // Place messages into free words
  wire fault_local = cfg_fault_en && bd_cdc_local_fault;
  wire fault_remote = cfg_fault_en && bd_cdc_remote_fault && !bd_cdc_local_fault;

  reg [1023:0] fill_words;
  reg [15:0] fill_ctrl;
  reg [15:0] free;
  reg [15:0] taken;
  reg [2:0] nack_placed;
  reg [1:0] msg_placed;
  wire nack_first = (nack_left == BD_NACK_COPIES[NACK_CNT_W-1:0]);
  wire [1:0] place_max = nack_first ? 2'd2 : 2'd3;
  reg [3:0] fill_type;
  integer w;
  integer q;
  integer k;

  always @(*) begin
    fill_words = bd_mtx_beat;
    fill_ctrl = bd_mtx_beat_ctrl;
    q = 0;
    taken = 16'd0;
    nack_placed = 3'd0;
    msg_placed = 2'd0;

    // Mark idle and slot words
    for (w = 0; w < WORDS; w = w + 1) begin
      fill_type = bd_mtx_beat[64*w+:4];
      free[w]   = bd_mtx_beat_ctrl[w] && (fill_type == BD_T_IDLE || fill_type == BD_T_SLOT);
    end

    if (fault_local) begin
      fill_words = {WORDS{FAULT_WORD}};
      fill_ctrl  = {WORDS{1'b1}};
    end else if (fault_remote) begin
      fill_words = {WORDS{IDLE_WORD}};
      fill_ctrl  = {WORDS{1'b1}};
    end else begin

      // Copy the NACK into word 1 of each block
      for (q = 0; q < BLOCKS; q = q + 1) begin
        if (free[4*q+1] && ({3'd0, nack_placed} < nack_left)) begin
          taken[4*q+1] = 1'b1;
          fill_words[64*(4*q+1)+:64] = nack_word;
          nack_placed = nack_placed + 3'd1;
        end
      end

      // Put up to three queue entries in order in the other free words. Only
      // two go in a beat that starts a NACK, so the message event fits its
      // two bits.
      for (w = 0; w < WORDS; w = w + 1) begin
        if (free[w] && !taken[w] && ({1'b0, msg_placed} < queue_count) &&
            (msg_placed != place_max)) begin
          taken[w] = 1'b1;
          case (msg_placed)
            2'd0: fill_words[64*w+:64] = queue_head;
            2'd1: fill_words[64*w+:64] = queue_second;
            default: fill_words[64*w+:64] = queue_third;
          endcase
          msg_placed = msg_placed + 2'd1;
        end
      end

      // Turn unused slots into idles
      for (w = 0; w < WORDS; w = w + 1) begin
        if (free[w] && !taken[w]) fill_words[64*w+:64] = IDLE_WORD;
      end
    end

    if (!req_d2) begin
      nack_placed = 3'd0;
      msg_placed  = 2'd0;
    end
  end

  // Update the queue and NACK state
  wire queue_push = accept && !msg_nack;
  wire [NACK_CNT_W-1:0] nack_left_next = nack_start ? BD_NACK_COPIES[NACK_CNT_W-1:0]
                                                    : nack_left - {3'd0, nack_placed};

  // The MAC forms the beat one cycle before the fill sees it, so a slot beat
  // formed now already covers four of the remaining NACK copies
  wire slot_formed = req_d1 && bd_pcs_slot_req;
  wire [NACK_CNT_W-1:0] slot_copies = slot_formed ? BLOCKS[NACK_CNT_W-1:0] : {NACK_CNT_W{1'b0}};
  wire urgent_next = queue_push && msg_urgent && !bd_pcs_slot_req && !urgent_wait;

  // Clear the credit marks of the entries placed
  reg [BD_PCS_MSGQ_DEPTH-1:0] credit_next;
  always @(*) begin
    credit_next = queue_credit;
    if (msg_placed != 2'd0) credit_next[queue_rd] = 1'b0;
    if (msg_placed > 2'd1) credit_next[queue_rd+2'd1] = 1'b0;
    if (msg_placed > 2'd2) credit_next[queue_rd+2'd2] = 1'b0;
    if (queue_push) credit_next[queue_wr] = msg_credit;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd <= {QPTR_W{1'b0}};
      queue_wr <= {QPTR_W{1'b0}};
      queue_count <= {QCNT_W{1'b0}};
      nack_pend_valid <= 1'b0;
      nack_left <= {NACK_CNT_W{1'b0}};
      urgent_wait <= 1'b0;
      urgent_pend <= 1'b0;
      urgent_seen <= 1'b0;
      queue_credit <= {BD_PCS_MSGQ_DEPTH{1'b0}};
      bd_pcs_slot_req <= 1'b0;
    end else begin
      if (queue_push) queue_wr <= queue_wr + 1'b1;
      queue_rd <= queue_rd + msg_placed;
      queue_count <= queue_count + {2'd0, queue_push} - {1'b0, msg_placed};
      queue_credit <= credit_next;
      urgent_seen <= msg_valid && msg_urgent && !msg_nack && !accept;

      if (accept && msg_nack) nack_pend_valid <= 1'b1;
      else if (nack_start) nack_pend_valid <= 1'b0;
      nack_left <= nack_left_next;

      // Hold the slot request until the formed beats cover every NACK copy,
      // and after an urgent message until the MAC has formed one slot beat.
      // A request in a cycle without a beat forms nothing.
      urgent_wait <= urgent_next;
      urgent_pend <= (urgent_pend && !slot_formed) || urgent_wait;
      bd_pcs_slot_req <= (nack_left_next > slot_copies) || urgent_wait ||
          (urgent_pend && !slot_formed);
    end
  end

  // Store message words
  always @(posedge clk) begin
    if (queue_push) queue_word[queue_wr] <= accept_word;
    if (accept && msg_nack) nack_pend_word <= accept_word;
    if (nack_start) nack_word <= nack_pend_word;
  end

  // Register the filled beat
  reg          valid_s1;
  reg          reseed_s1;
  reg [1023:0] words_s1;
  reg [  15:0] ctrl_s1;
  reg [   3:0] mark_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      reseed_s1 <= 1'b0;
      ctrl_s1 <= 16'd0;
      mark_s1 <= 4'd0;
      bd_pcs_ev_msg_sent <= 2'd0;
    end else begin
      valid_s1 <= req_d2;
      reseed_s1 <= reseed_d2;
      ctrl_s1 <= fill_ctrl;
      mark_s1 <= bd_mtx_beat_mark;
      bd_pcs_ev_msg_sent <= msg_placed + {1'b0, nack_placed != 3'd0 && nack_first};
    end
  end

  always @(posedge clk) begin
    words_s1 <= fill_words;
  end

  // Encode the four blocks
  wire [1027:0] plain_s1;
  genvar b;

  generate
    for (b = 0; b < BLOCKS; b = b + 1) begin : g_enc
      bd_pcs_enc u_enc (
          .words(words_s1[256*b+:256]),
          .ctrl (ctrl_s1[4*b+:4]),
          .block(plain_s1[BD_BLOCK_W*b+:BD_BLOCK_W])
      );
    end
  endgenerate

  // Scramble the block payloads
  reg  [  57:0] scr_state;
  wire [  57:0] scr_used = reseed_s1 ? BD_SCR_SEED : scr_state;
  wire [1023:0] key;
  wire [  57:0] scr_next;
  reg  [1027:0] scrambled;

  bd_pcs_key u_key (
      .state     (scr_used),
      .key       (key),
      .state_next(scr_next)
  );

  always @(*) begin
    scrambled = plain_s1;
    for (k = 0; k < BLOCKS; k = k + 1) begin
      scrambled[BD_BLOCK_W*k+1+:256] = plain_s1[BD_BLOCK_W*k+1+:256] ^ key[256*k+:256];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_state <= BD_SCR_SEED;
      bd_pcs_tx_beat_mark <= 4'd0;
    end else begin
      if (valid_s1) scr_state <= scr_next;
      bd_pcs_tx_beat_mark <= mark_s1;
    end
  end

  always @(posedge clk) begin
    bd_pcs_tx_beat <= scrambled;
  end

endmodule
