// MAC receive per-word decode

module bd_mrx_delin_word (
    clk,
    rst_n,
    bd_cdc_valid,
    bd_cdc_words,
    bd_cdc_ctrl,
    bd_cdc_poison,
    bd_cdc_first,
    bd_cdc_byp,
    bd_cdc_age,
    time_now,
    bd_mrx_word_valid_s1,
    bd_mrx_word_first_s1,
    bd_mrx_word_byp_s1,
    bd_mrx_word_start_s1,
    bd_mrx_word_end_s1,
    bd_mrx_word_half_s1,
    bd_mrx_word_msg_first_s1,
    bd_mrx_word_msg_drop_s1,
    bd_mrx_word_ack_valid_s1,
    bd_mrx_word_ack_s1,
    bd_mrx_word_status_s1,
    bd_mrx_word_bytes_s1,
    bd_mrx_word_data_s1,
    bd_mrx_word_fields_s1,
    bd_mrx_word_time_s1
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer BLOCKS = BD_BLOCKS_PER_BEAT;
  localparam integer BLOCK_WORDS = WORDS / BLOCKS;
  localparam integer HALF_W = BD_WORD_W;
  localparam integer TYPE_W = BD_MRX_TYPE_W;
  localparam integer BYTES_W = BD_MRX_BYTES_W;
  localparam integer ST_W = BD_MRX_STATUS_W;
  localparam integer AGE_W = BD_MRX_AGE_W;
  localparam integer TERM_W = BD_MRX_TERM_BYTES_W;
  localparam integer BYTE_W = BD_MRX_BYTE_W;

  // Frame fields as they sit in a segment entry, class lowest
  localparam integer FIELD_W = BD_CLASS_W + BD_SEQ_W + BD_REPLAY_W;
  localparam integer FA_W = FIELD_W + AGE_W;

  localparam [BYTES_W-1:0] WORD_BYTES = BD_MRX_WORD_BYTES[BYTES_W-1:0];

  input wire clk;
  input wire rst_n;

  // beat stream from the crossing
  input wire bd_cdc_valid;
  input wire [BD_WORDS_W-1:0] bd_cdc_words;
  input wire [WORDS-1:0] bd_cdc_ctrl;
  input wire [BLOCKS-1:0] bd_cdc_poison;
  input wire bd_cdc_first;
  input wire bd_cdc_byp;
  input wire [BLOCKS * AGE_W-1:0] bd_cdc_age;
  input wire [BD_TIME_W-1:0] time_now;

  // classes of every word, registered with the beat
  output reg bd_mrx_word_valid_s1;
  output reg bd_mrx_word_first_s1;
  output reg bd_mrx_word_byp_s1;
  output reg [WORDS-1:0] bd_mrx_word_start_s1;
  output reg [WORDS-1:0] bd_mrx_word_end_s1;
  output reg [WORDS-1:0] bd_mrx_word_half_s1;
  output reg [WORDS-1:0] bd_mrx_word_msg_first_s1;
  output reg [BD_MRX_EV_MSG_W-1:0] bd_mrx_word_msg_drop_s1;
  output reg bd_mrx_word_ack_valid_s1;
  output reg [BD_SEQ_W-1:0] bd_mrx_word_ack_s1;
  output reg [ST_W*WORDS-1:0] bd_mrx_word_status_s1;
  output reg [BYTES_W*WORDS-1:0] bd_mrx_word_bytes_s1;
  output reg [HALF_W*WORDS-1:0] bd_mrx_word_data_s1;
  output reg [FA_W*WORDS-1:0] bd_mrx_word_fields_s1;
  output reg [BD_TIME_W-1:0] bd_mrx_word_time_s1;

  integer                     w;
  integer                     b;

  // Classify every word of the beat on its own, with block poison applied
  reg     [        WORDS-1:0] k_start;
  reg     [        WORDS-1:0] k_end;
  reg     [        WORDS-1:0] k_half;
  reg     [        WORDS-1:0] k_msg;
  reg     [   ST_W*WORDS-1:0] k_status;
  reg     [BYTES_W*WORDS-1:0] k_bytes;
  reg     [ HALF_W*WORDS-1:0] k_data;
  reg     [   FA_W*WORDS-1:0] k_fields;
  reg     [       TYPE_W-1:0] word_type;
  reg                         blocked;

  always @(*) begin
    k_start   = {WORDS{1'b0}};
    k_end     = {WORDS{1'b0}};
    k_half    = {WORDS{1'b0}};
    k_msg     = {WORDS{1'b0}};
    k_status  = {(ST_W * WORDS) {1'b0}};
    k_bytes   = {(BYTES_W * WORDS) {1'b0}};
    k_data    = bd_cdc_words;
    k_fields  = {(FA_W * WORDS) {1'b0}};
    word_type = {TYPE_W{1'b0}};
    blocked   = 1'b0;
    for (w = 0; w < WORDS; w = w + 1) begin
      word_type = bd_cdc_words[HALF_W*w+:TYPE_W];
      blocked = bd_cdc_poison[w/BLOCK_WORDS] ||
          (bd_cdc_ctrl[w] && word_type == BD_T_ERROR && bd_cdc_words[HALF_W*w+BD_ERROR_POISON_BIT]);
      k_bytes[BYTES_W*w+:BYTES_W] = WORD_BYTES;
      k_status[ST_W*w+:ST_W] = blocked ? BD_ST_POISON : BD_ST_ERROR;
      k_fields[FA_W*w+:FA_W] = {
        bd_cdc_age[AGE_W*(w/BLOCK_WORDS)+:AGE_W],
        bd_cdc_words[HALF_W*w+BD_ST_REPLAY_LSB+:BD_REPLAY_W],
        bd_cdc_words[HALF_W*w+BD_ST_SEQ_LSB+:BD_SEQ_W],
        bd_cdc_words[HALF_W*w+BD_ST_CLASS_LSB+:BD_CLASS_W]
      };
      if (!bd_cdc_ctrl[w]) begin
        k_half[w] = 1'b1;
      end else if (word_type == BD_T_START) begin
        // A start inside a frame cuts it short, so the open frame ends as truncated
        k_start[w] = 1'b1;
        k_end[w]   = 1'b1;
        if (!blocked) k_status[ST_W*w+:ST_W] = BD_ST_LENGTH;
      end else if (word_type >= BD_T_TERM0) begin
        k_end[w]  = 1'b1;
        k_half[w] = (word_type[TERM_W-1:0] != {TERM_W{1'b0}});
        if (!blocked) k_status[ST_W*w+:ST_W] = BD_ST_OK;
        k_bytes[BYTES_W*w+:BYTES_W] = {1'b0, word_type[TERM_W-1:0]};
        k_data[HALF_W*w+:HALF_W] = {{BYTE_W{1'b0}}, bd_cdc_words[HALF_W*w+BYTE_W+:HALF_W-BYTE_W]};
        for (b = 1; b < BD_MRX_WORD_BYTES; b = b + 1) begin
          if (b >= word_type[TERM_W-1:0]) k_data[HALF_W*w+BYTE_W*b+:BYTE_W] = {BYTE_W{1'b0}};
        end
      end else if (word_type == BD_T_ABORT) begin
        k_end[w] = 1'b1;
        if (!blocked) k_status[ST_W*w+:ST_W] = BD_ST_RETRY;
      end else if (word_type == BD_T_MSG) begin
        k_msg[w] = 1'b1;
      end else if ((word_type != BD_T_IDLE) && (word_type != BD_T_SLOT)) begin
        k_end[w] = 1'b1;
      end

      // Poison ends a frame and hides every other meaning of the word
      k_start[w] = ~blocked & k_start[w];
      k_end[w]   = blocked | k_end[w];
      k_half[w]  = ~blocked & k_half[w];
      k_msg[w]   = ~blocked & k_msg[w];
    end
  end

  // Mark the first message of each block and count the others as dropped
  reg [          WORDS-1:0] k_msg_first;
  reg [BD_MRX_EV_MSG_W-1:0] k_msg_drop;
  always @(*) begin
    k_msg_first = {WORDS{1'b0}};
    k_msg_drop  = {BD_MRX_EV_MSG_W{1'b0}};
    for (w = 0; w < WORDS; w = w + 1) begin
      k_msg_first[w] = k_msg[w];
      for (b = (w / BLOCK_WORDS) * BLOCK_WORDS; b < w; b = b + 1) begin
        if (k_msg[b]) k_msg_first[w] = 1'b0;
      end
      k_msg_drop = k_msg_drop + {{(BD_MRX_EV_MSG_W - 1) {1'b0}}, k_msg[w] & ~k_msg_first[w]};
    end
  end

  // Keep the ACK of the last accepted START word whose valid bit is set, picked in a tree of
  // word pairs rather than a chain over the beat
  reg     [         WORDS-1:0] ack_hit;
  reg     [BD_SEQ_W*WORDS-1:0] ack_pick;
  integer                      span;
  always @(*) begin
    for (w = 0; w < WORDS; w = w + 1) begin
      ack_hit[w] = k_start[w] & bd_cdc_words[HALF_W*w+BD_ST_ACK_VALID];
      ack_pick[BD_SEQ_W*w+:BD_SEQ_W] = {BD_SEQ_W{ack_hit[w]}} &
          bd_cdc_words[HALF_W*w+BD_ST_ACK_LSB+:BD_SEQ_W];
    end
    for (span = 1; span < WORDS; span = span * 2) begin
      for (w = 0; w < WORDS; w = w + 2 * span) begin
        if (ack_hit[w+span]) ack_pick[BD_SEQ_W*w+:BD_SEQ_W] = ack_pick[BD_SEQ_W*(w+span)+:BD_SEQ_W];
        ack_hit[w] = ack_hit[w] | ack_hit[w+span];
      end
    end
  end

  // Register the classes with the beat
  // The beat valid is applied only here, because it comes late through the bypass hold.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_mrx_word_valid_s1     <= 1'b0;
      bd_mrx_word_first_s1     <= 1'b0;
      bd_mrx_word_byp_s1       <= 1'b0;
      bd_mrx_word_start_s1     <= {WORDS{1'b0}};
      bd_mrx_word_end_s1       <= {WORDS{1'b0}};
      bd_mrx_word_half_s1      <= {WORDS{1'b0}};
      bd_mrx_word_msg_first_s1 <= {WORDS{1'b0}};
      bd_mrx_word_msg_drop_s1  <= {BD_MRX_EV_MSG_W{1'b0}};
      bd_mrx_word_ack_valid_s1 <= 1'b0;
    end else begin
      bd_mrx_word_valid_s1     <= bd_cdc_valid;
      bd_mrx_word_first_s1     <= bd_cdc_first;
      bd_mrx_word_byp_s1       <= bd_cdc_byp;
      bd_mrx_word_start_s1     <= {WORDS{bd_cdc_valid}} & k_start;
      bd_mrx_word_end_s1       <= {WORDS{bd_cdc_valid}} & k_end;
      bd_mrx_word_half_s1      <= {WORDS{bd_cdc_valid}} & k_half;
      bd_mrx_word_msg_first_s1 <= {WORDS{bd_cdc_valid}} & k_msg_first;
      bd_mrx_word_msg_drop_s1  <= {BD_MRX_EV_MSG_W{bd_cdc_valid}} & k_msg_drop;
      bd_mrx_word_ack_valid_s1 <= bd_cdc_valid & ack_hit[0];
    end
  end

  // Beat payload needs no reset
  always @(posedge clk) begin
    bd_mrx_word_time_s1   <= time_now;
    bd_mrx_word_status_s1 <= k_status;
    bd_mrx_word_bytes_s1  <= k_bytes;
    bd_mrx_word_data_s1   <= k_data;
    bd_mrx_word_fields_s1 <= k_fields;
    bd_mrx_word_ack_s1    <= {BD_SEQ_W{bd_cdc_valid}} & ack_pick[0+:BD_SEQ_W];
  end

endmodule
