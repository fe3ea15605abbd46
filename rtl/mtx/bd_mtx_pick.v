// MAC transmit beat former

module bd_mtx_pick (
    clk,
    rst_n,
    bd_mtx_merge_valid_s3,
    bd_mtx_merge_count_s3,
    bd_mtx_fifo_front,
    bd_pcs_req,
    bd_pcs_slot_req,
    bd_llr_purge,
    bd_llr_ack,
    bd_llr_ack_valid,
    bd_mtx_fifo_fill,
    bd_mtx_fifo_req,
    bd_mtx_beat_valid,
    bd_mtx_beat,
    bd_mtx_beat_ctrl,
    bd_mtx_beat_mark,
    bd_mtx_slot_debt,
    bd_mtx_ev_filler
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AW = BD_MTX_FIFO_AW;
  localparam integer IW = BD_MTX_IW;
  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer INDEX_W = BD_MTX_OFF_W - 1;
  localparam integer FILL_PAD = AW + 1 - INDEX_W;
  localparam integer BODY_W = BD_WORD_W - 2 * BD_MTX_TYPE_W;
  localparam integer SLOT_DATA = WORDS - BD_BLOCKS_PER_BEAT;
  localparam [INDEX_W-1:0] NEED_FULL = WORDS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] NEED_SLOT = SLOT_DATA[INDEX_W-1:0];
  localparam integer SLOT_LEAD = BD_MTX_BLOCK_WORDS - 1 - BD_MTX_SLOT_WORD;
  localparam [INDEX_W-1:0] SLOT_ROUND = SLOT_LEAD[INDEX_W-1:0];
  localparam [BD_WORD_W-1:0] SLOT_WORD = {{(BD_WORD_W - BD_MTX_TYPE_W) {1'b0}}, BD_T_SLOT};
  localparam [BD_WORD_W-1:0] IDLE_WORD = {{(BD_WORD_W - BD_MTX_TYPE_W) {1'b0}}, BD_T_IDLE};

  input wire clk;
  input wire rst_n;

  // words entering the buffer
  input wire bd_mtx_merge_valid_s3;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_merge_count_s3;

  // oldest words of the buffer
  input wire [IW*WORDS-1:0] bd_mtx_fifo_front;

  // request pacing
  input wire bd_pcs_req;
  input wire bd_pcs_slot_req;

  // discard of the words held at a mode change
  input wire bd_llr_purge;

  // cumulative ACK of the retry receiver
  input wire [BD_SEQ_W-1:0] bd_llr_ack;
  input wire bd_llr_ack_valid;

  // fill, and the request that takes words in this cycle
  output wire [AW:0] bd_mtx_fifo_fill;
  output reg bd_mtx_fifo_req;

  // beat out
  output reg bd_mtx_beat_valid;
  output reg [BD_WORDS_W-1:0] bd_mtx_beat;
  output reg [WORDS-1:0] bd_mtx_beat_ctrl;
  output reg [BD_BLOCKS_PER_BEAT-1:0] bd_mtx_beat_mark;

  // slot beat formed, owed back from later IDLE words
  output reg bd_mtx_slot_debt;
  output reg [BD_MTX_FILLER_W-1:0] bd_mtx_ev_filler;

  reg [AW:0] fill;
  reg [AW:0] dead;

  assign bd_mtx_fifo_fill = fill;

  // Discard window of a mode change. The input stage drops what it holds at
  // once, and the beats already past it reach the word buffer within the two
  // cycles after, so the buffer marks every word it takes over three cycles.
  reg  [1:0] purge_delay;
  wire       purge = bd_llr_purge | (|purge_delay);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) purge_delay <= 2'b00;
    else purge_delay <= {purge_delay[0], bd_llr_purge};
  end

  // Patch for every START word of the beat: the ACK field, its valid bit and the
  // share of the check that they add. The check is linear in the payload, so the
  // check that the group stage worked out with a zero field stays valid once this
  // share is XORed in, and only the START words leaving now get the current E.
  localparam integer ACK_FIELD_W = BD_SEQ_W + 1;
  localparam integer ACK_PAYLOAD_LSB = BD_ST_ACK_LSB - BD_ST_SEQ_LSB;
  wire [ACK_FIELD_W-1:0] ack_field = {bd_llr_ack_valid, bd_llr_ack & {BD_SEQ_W{bd_llr_ack_valid}}};
  wire [BD_MTX_START_BITS_W-1:0] ack_payload = {
    {(BD_MTX_START_BITS_W - ACK_PAYLOAD_LSB - ACK_FIELD_W) {1'b0}},
    ack_field,
    {ACK_PAYLOAD_LSB{1'b0}}
  };
  wire [BD_MTX_START_BITS_W-1:0] zero_payload = {BD_MTX_START_BITS_W{1'b0}};
  wire [BD_CHECK_W-1:0] ack_check = bd_mtx_check(ack_payload) ^ bd_mtx_check(zero_payload);
  wire [BD_WORD_W-1:0] ack_patch = {ack_check, ack_payload, {BD_ST_SEQ_LSB{1'b0}}};

  // Pick the words of the next beat
  reg [IW-1:0] pick;
  reg [BD_WORDS_W-1:0] beat_c;
  reg [WORDS-1:0] ctrl_c;
  reg [BD_BLOCKS_PER_BEAT-1:0] mark_c;
  reg [INDEX_W-1:0] taken;
  reg [BD_MTX_FILLER_W-1:0] filler;
  reg [INDEX_W-1:0] index;
  reg [INDEX_W-1:0] need;
  integer q;

  // Word q takes buffer word q, less the slots ahead of it, so every
  // position has a fixed index and no count runs along the beat
  always @(*) begin
    beat_c = {BD_WORDS_W{1'b0}};
    ctrl_c = {WORDS{1'b0}};
    mark_c = {BD_BLOCKS_PER_BEAT{1'b0}};
    filler = {BD_MTX_FILLER_W{1'b0}};
    index  = {INDEX_W{1'b0}};
    pick   = {IW{1'b0}};
    need   = bd_pcs_slot_req ? NEED_SLOT : NEED_FULL;
    taken  = ({{FILL_PAD{1'b0}}, need} <= fill) ? need : fill[INDEX_W-1:0];
    for (q = 0; q < WORDS; q = q + 1) begin
      index = bd_pcs_slot_req ? q[INDEX_W-1:0] - ((q[INDEX_W-1:0] + SLOT_ROUND) >> BD_MTX_BLOCK_WORDS_LOG2) :
          q[INDEX_W-1:0];
      if (bd_pcs_slot_req && (q % BD_MTX_BLOCK_WORDS == BD_MTX_SLOT_WORD)) begin
        beat_c[BD_WORD_W*q+:BD_WORD_W] = SLOT_WORD;
        ctrl_c[q] = 1'b1;
      end else if (({{FILL_PAD{1'b0}}, index} < fill) && (purge || ({{FILL_PAD{1'b0}}, index} < dead))) begin
        // Send a discarded word as IDLE. Its time stamp mark stays, so that the
        // stamps of the frames behind it keep their tags.
        pick = bd_mtx_fifo_front[IW*index+:IW];
        beat_c[BD_WORD_W*q+:BD_WORD_W] = IDLE_WORD;
        ctrl_c[q] = 1'b1;
        if (pick[BD_MTX_IW_TS]) mark_c[q/BD_MTX_BLOCK_WORDS] = 1'b1;
      end else if ({{FILL_PAD{1'b0}}, index} < fill) begin
        pick = bd_mtx_fifo_front[IW*index+:IW];
        if (pick[BD_MTX_IW_CTRL])
          beat_c[BD_WORD_W*q+:BD_WORD_W] = {
            pick[BODY_W-1:0], {BD_MTX_TYPE_W{1'b0}}, pick[BD_MTX_IW_TYPE+:BD_MTX_TYPE_W]
          };
        else beat_c[BD_WORD_W*q+:BD_WORD_W] = pick[BD_WORD_W-1:0];
        if (pick[BD_MTX_IW_CTRL] && (pick[BD_MTX_IW_TYPE+:BD_MTX_TYPE_W] == BD_T_START))
          beat_c[BD_WORD_W*q+:BD_WORD_W] = beat_c[BD_WORD_W*q+:BD_WORD_W] ^ ack_patch;
        ctrl_c[q] = pick[BD_MTX_IW_CTRL];
        if (pick[BD_MTX_IW_TS]) mark_c[q/BD_MTX_BLOCK_WORDS] = 1'b1;
      end else begin
        // Fill an empty buffer with idle words, which the receiver drops
        beat_c[BD_WORD_W*q+:BD_WORD_W] = IDLE_WORD;
        ctrl_c[q] = 1'b1;
        filler = filler + 1'b1;
      end
    end
  end

  wire [BD_MTX_OFF_W-1:0] popped = bd_mtx_fifo_req ? {1'b0, taken} : {BD_MTX_OFF_W{1'b0}};
  wire [BD_MTX_OFF_W-1:0] pushed = bd_mtx_merge_valid_s3 ? bd_mtx_merge_count_s3 : {BD_MTX_OFF_W{1'b0}};
  wire [AW:0] popped_wide = {{(AW + 1 - BD_MTX_OFF_W) {1'b0}}, popped};
  wire [AW:0] fill_next = fill + {{(AW + 1 - BD_MTX_OFF_W) {1'b0}}, pushed} - popped_wide;

  // Count the discarded words at the front of the buffer. A purge covers every
  // word held after this cycle, and the count then falls as the words leave.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dead <= {(AW + 1) {1'b0}};
    else if (purge) dead <= fill_next;
    else if (dead > popped_wide) dead <= dead - popped_wide;
    else dead <= {(AW + 1) {1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill              <= {(AW + 1) {1'b0}};
      bd_mtx_fifo_req   <= 1'b0;
      bd_mtx_beat_valid <= 1'b0;
      bd_mtx_beat_ctrl  <= {WORDS{1'b0}};
      bd_mtx_beat_mark  <= {BD_BLOCKS_PER_BEAT{1'b0}};
      bd_mtx_slot_debt  <= 1'b0;
      bd_mtx_ev_filler  <= {BD_MTX_FILLER_W{1'b0}};
    end else begin
      bd_mtx_fifo_req   <= bd_pcs_req;
      fill              <= fill_next;
      bd_mtx_beat_valid <= bd_mtx_fifo_req;
      bd_mtx_beat_ctrl  <= bd_mtx_fifo_req ? ctrl_c : {WORDS{1'b0}};
      bd_mtx_beat_mark  <= bd_mtx_fifo_req ? mark_c : {BD_BLOCKS_PER_BEAT{1'b0}};
      bd_mtx_slot_debt  <= bd_mtx_fifo_req && bd_pcs_slot_req;
      bd_mtx_ev_filler  <= bd_mtx_fifo_req ? filler : {BD_MTX_FILLER_W{1'b0}};
    end
  end

  // Beat data needs no reset
  always @(posedge clk) begin
    if (bd_mtx_fifo_req) bd_mtx_beat <= beat_c;
  end

endmodule
