// MAC transmit word counts and offsets

module bd_mtx_group (
    clk,
    rst_n,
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
    bd_lane_mk_debt,
    bd_pcs_slot_req,
    bd_pcs_msg_wait,
    bd_mtx_fifo_fill,
    bd_mtx_fifo_req,
    bd_mtx_slot_owed,
    bd_mtx_group_valid_s2,
    bd_mtx_group_data_s2,
    bd_mtx_group_first_s2,
    bd_mtx_group_start_s2,
    bd_mtx_group_mark_s2,
    bd_mtx_group_nd_s2,
    bd_mtx_group_end_s2,
    bd_mtx_group_type_s2,
    bd_mtx_group_off_s2,
    bd_mtx_group_total_s2,
    bd_mtx_group_fix_valid_s2,
    bd_mtx_group_fix_seg_s2,
    bd_mtx_group_fix_sel_s2,
    bd_mtx_group_fix_word_s2,
    bd_mtx_group_fix_byte_s2,
    bd_mtx_group_tag_push,
    bd_mtx_group_tag,
    bd_mtx_ev_frames,
    bd_mtx_ev_bytes,
    bd_mtx_ev_err,
    bd_mtx_ev_oversize,
    bd_mtx_ev_drop,
    bd_mtx_ev_abort,
    bd_mtx_ev_bins,
    bd_mtx_ev_debt_paid
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEGS = BD_MTX_SEGS;
  localparam integer NB_W = BD_MTX_WORD_BYTE_W;
  localparam [BD_MTX_CNT_W-1:0] SEG_WORDS = BD_MTX_SEG_WORDS[BD_MTX_CNT_W-1:0];
  localparam [BD_MTX_CNT_W-1:0] SHORT_WORDS = BD_MTX_SHORT_WORDS[BD_MTX_CNT_W-1:0];
  localparam [NB_W-1:0] FCS_REST = BD_MTX_FCS_BYTES[NB_W-1:0];
  localparam [BD_MTX_DIC_SUM_W-1:0] DIC_BASE = BD_DIC_BASE[BD_MTX_DIC_SUM_W-1:0];
  localparam [BD_MTX_IDLE_W-1:0] IDLE_PAIR = 2;

  // Zero extensions
  localparam integer DEBT_PAD = BD_MTX_DEBT_W + 1 - BD_MTX_IDLE_W;
  localparam integer DIC_PAD = BD_MTX_DIC_SUM_W - BD_MTX_DIC_W;
  localparam integer IDLE_PAD = BD_MTX_IDLE_W - 1;
  localparam integer BEAT_PAD = BD_MTX_PAID_W - BD_MTX_IDLE_W;
  localparam integer FILL_PAD = BD_MTX_PAID_W - BD_MTX_FILLER_W;
  localparam integer FILL_SHARE_PAD = BD_MTX_FILLER_W - BD_MTX_SHARE_W;
  localparam integer MARK_PAD = BD_MTX_DEBT_W - BD_MTX_PAID_W;
  localparam integer OFF_PAD = BD_MTX_OFF_W - BD_MTX_IDLE_W;
  localparam integer EV_PAD = BD_MTX_EV_W - 1;
  localparam integer FIX_PAD = BD_MTX_OFF_W - BD_MTX_FPOS_W + BD_MTX_FIX_BYTE_W;

  input wire clk;
  input wire rst_n;

  // segment beat from the input stage
  input wire bd_mtx_in_valid_s1;
  input wire [BD_MTX_DATA_W-1:0] bd_mtx_in_data_s1;
  input wire [SEGS-1:0] bd_mtx_in_use_s1;
  input wire [SEGS-1:0] bd_mtx_in_sop_s1;
  input wire [SEGS-1:0] bd_mtx_in_end_s1;
  input wire [SEGS*BD_MTX_KIND_W-1:0] bd_mtx_in_kind_s1;
  input wire [SEGS*BD_MTX_BYTES_W-1:0] bd_mtx_in_bytes_s1;
  input wire [SEGS-1:0] bd_mtx_in_short_s1;
  input wire [SEGS*BD_MTX_K_W-1:0] bd_mtx_in_k_s1;
  input wire [BD_MTX_LENS_W-1:0] bd_mtx_in_len_s1;
  input wire [BD_MTX_CLASSES_W-1:0] bd_mtx_in_class_s1;
  input wire [BD_MTX_SEQS_W-1:0] bd_mtx_in_seq_s1;
  input wire [BD_MTX_REPLAYS_W-1:0] bd_mtx_in_replay_s1;
  input wire [SEGS-1:0] bd_mtx_in_ts_s1;
  input wire [BD_MTX_TAGS_W-1:0] bd_mtx_in_tag_s1;
  input wire [SEGS-1:0] bd_mtx_in_ev_err_s1;
  input wire [SEGS-1:0] bd_mtx_in_ev_over_s1;
  input wire [SEGS-1:0] bd_mtx_in_ev_drop_s1;
  input wire [SEGS-1:0] bd_mtx_in_ev_abort_s1;

  // marker debt, slot request, and messages waiting for IDLE words
  input wire bd_lane_mk_debt;
  input wire bd_pcs_slot_req;
  input wire bd_pcs_msg_wait;

  // word buffer fill, and the request that takes words in this cycle
  input wire [BD_MTX_FIFO_AW:0] bd_mtx_fifo_fill;
  input wire bd_mtx_fifo_req;

  // slot debt high enough to hold back credit slots
  output reg bd_mtx_slot_owed;

  // segment descriptors and list offsets
  output reg bd_mtx_group_valid_s2;
  output reg [BD_MTX_DATA_W-1:0] bd_mtx_group_data_s2;
  output reg [SEGS-1:0] bd_mtx_group_first_s2;
  output reg [SEGS*BD_MTX_START_W-1:0] bd_mtx_group_start_s2;
  output reg [SEGS-1:0] bd_mtx_group_mark_s2;
  output reg [SEGS*BD_MTX_CNT_W-1:0] bd_mtx_group_nd_s2;
  output reg [SEGS-1:0] bd_mtx_group_end_s2;
  output reg [SEGS*BD_MTX_TYPE_W-1:0] bd_mtx_group_type_s2;
  output reg [SEGS*BD_MTX_OFF_W-1:0] bd_mtx_group_off_s2;
  output reg [BD_MTX_OFF_W-1:0] bd_mtx_group_total_s2;

  // FCS fix-ups, word index within the segment
  output reg [BD_MTX_FIXES-1:0] bd_mtx_group_fix_valid_s2;
  output reg [BD_MTX_FIXES*BD_MTX_SEG_IDX_W-1:0] bd_mtx_group_fix_seg_s2;
  output reg [BD_MTX_FIXES*BD_MTX_FIX_SEL_W-1:0] bd_mtx_group_fix_sel_s2;
  output reg [BD_MTX_FIXES*BD_MTX_OFF_W-1:0] bd_mtx_group_fix_word_s2;
  output reg [BD_MTX_FIXES*BD_MTX_FIX_BYTE_W-1:0] bd_mtx_group_fix_byte_s2;

  // time stamp tags in start order
  output reg [BD_MTX_FIXES-1:0] bd_mtx_group_tag_push;
  output reg [BD_MTX_FIXES*BD_MTX_TAG_ENTRY_W-1:0] bd_mtx_group_tag;

  // statistics events
  output reg [BD_MTX_EV_W-1:0] bd_mtx_ev_frames;
  output reg [BD_MTX_EV_BYTES_W-1:0] bd_mtx_ev_bytes;
  output reg [BD_MTX_EV_W-1:0] bd_mtx_ev_err;
  output reg [BD_MTX_EV_W-1:0] bd_mtx_ev_oversize;
  output reg [BD_MTX_EV_W-1:0] bd_mtx_ev_drop;
  output reg [BD_MTX_EV_W-1:0] bd_mtx_ev_abort;
  output reg [BD_MTX_EV_BINS_W-1:0] bd_mtx_ev_bins;
  output reg [BD_MTX_PAID_W-1:0] bd_mtx_ev_debt_paid;

  // Count the filler IDLE words and the slot beat that the beat former sends
  // in this cycle, as it does. The debt logic takes them from these copies,
  // because the copies in the beat former arrive too late for its long chain.
  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer INDEX_W = BD_MTX_OFF_W - 1;
  localparam integer FILL_W = BD_MTX_FIFO_AW + 1;
  localparam integer SLOT_LEAD = BD_MTX_BLOCK_WORDS - 1 - BD_MTX_SLOT_WORD;
  localparam [INDEX_W-1:0] SLOT_ROUND = SLOT_LEAD[INDEX_W-1:0];

  reg slot_debt;
  reg [BD_MTX_FILLER_W-1:0] filler_words;
  reg [BD_MTX_FILLER_W-1:0] filler_c;
  reg [INDEX_W-1:0] index;
  integer q;

  always @(*) begin
    filler_c = {BD_MTX_FILLER_W{1'b0}};
    index = {INDEX_W{1'b0}};
    for (q = 0; q < WORDS; q = q + 1) begin
      index = bd_pcs_slot_req ? q[INDEX_W-1:0] - ((q[INDEX_W-1:0] + SLOT_ROUND) >> BD_MTX_BLOCK_WORDS_LOG2) :
          q[INDEX_W-1:0];
      if (!(bd_pcs_slot_req && (q % BD_MTX_BLOCK_WORDS == BD_MTX_SLOT_WORD)) &&
          !({{(FILL_W - INDEX_W) {1'b0}}, index} < bd_mtx_fifo_fill))
        filler_c = filler_c + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_debt    <= 1'b0;
      filler_words <= {BD_MTX_FILLER_W{1'b0}};
    end else begin
      slot_debt    <= bd_mtx_fifo_req && bd_pcs_slot_req;
      filler_words <= bd_mtx_fifo_req ? filler_c : {BD_MTX_FILLER_W{1'b0}};
    end
  end

  // Deficit idle count, marker and slot debt, IDLE word share count
  reg [BD_MTX_DIC_W-1:0] dic;
  reg [BD_MTX_DEBT_W-1:0] debt_mk;
  reg [BD_MTX_DEBT_W-1:0] debt_slot;
  reg [BD_MTX_SHARE_W-1:0] share;

  // Per-segment words and end fields, all segments side by side
  reg [SEGS-1:0] first_c;
  reg [SEGS-1:0] end_c;
  reg [SEGS-1:0] term_c;
  reg [SEGS*BD_MTX_CNT_W-1:0] nd_c;
  reg [SEGS*NB_W-1:0] nbytes_c;
  reg [SEGS*BD_MTX_FPOS_W-1:0] fpos_c;
  reg [SEGS*BD_MTX_TYPE_W-1:0] type_c;
  reg [SEGS*BD_MTX_START_W-1:0] start_c;
  reg [SEGS*BD_MTX_CNT_W-1:0] base_c;
  reg [SEGS*BD_MTX_FIX_SEL_W-1:0] sel_c;
  reg [SEGS*BD_MTX_LEN_W-1:0] flen_c;
  reg [SEGS*BD_MTX_BINS-1:0] bin_c;

  reg [BD_MTX_START_BITS_W-1:0] start_bits;
  reg [BD_MTX_K_W-1:0] kidx;
  reg [BD_MTX_BYTES_W-1:0] mbytes;
  reg [BD_MTX_BYTES_W-NB_W-1:0] whole_words;
  reg [NB_W-1:0] rest_bytes;
  reg [BD_MTX_LEN_W-1:0] flen;
  integer s;

  always @(*) begin
    first_c = bd_mtx_in_sop_s1 & bd_mtx_in_use_s1 & {SEGS{bd_mtx_in_valid_s1}};
    end_c   = bd_mtx_in_end_s1 & bd_mtx_in_use_s1 & {SEGS{bd_mtx_in_valid_s1}};
    for (s = 0; s < SEGS; s = s + 1) begin
      kidx = bd_mtx_in_k_s1[BD_MTX_K_W*s+:BD_MTX_K_W];
      mbytes = bd_mtx_in_bytes_s1[BD_MTX_BYTES_W*s+:BD_MTX_BYTES_W];
      whole_words = mbytes[BD_MTX_BYTES_W-1:NB_W];
      rest_bytes = mbytes[NB_W-1:0];
      term_c[s] = end_c[s] & (bd_mtx_in_kind_s1[BD_MTX_KIND_W*s+:BD_MTX_KIND_W] == BD_MTX_END_TERM);

      // Start word fields
      start_bits = {
        {BD_MTX_START_ZERO_W{1'b0}},
        bd_mtx_in_replay_s1[BD_REPLAY_W*s+:BD_REPLAY_W],
        bd_mtx_in_class_s1[BD_CLASS_W*s+:BD_CLASS_W],
        bd_mtx_in_seq_s1[BD_SEQ_W*s+:BD_SEQ_W]
      };
      start_c[BD_MTX_START_W*s+:BD_MTX_START_W] = {
        bd_mtx_check(start_bits), start_bits[BD_MTX_START_USED_W-1:0]
      };

      // Tail words with room for pad and FCS
      if (bd_mtx_in_short_s1[s]) begin
        nd_c[BD_MTX_CNT_W*s+:BD_MTX_CNT_W] = SHORT_WORDS -
            SEG_WORDS * {{(BD_MTX_CNT_W - BD_MTX_K_W) {1'b0}}, kidx};
        nbytes_c[NB_W*s+:NB_W] = {NB_W{1'b0}};
        fpos_c[BD_MTX_FPOS_W*s+:BD_MTX_FPOS_W] = BD_MTX_FPOS_PAD -
            BD_MTX_SEG_BYTES[BD_MTX_FPOS_W-1:0] * {{(BD_MTX_FPOS_W - BD_MTX_K_W) {1'b0}}, kidx};
        sel_c[BD_MTX_FIX_SEL_W*s+:BD_MTX_FIX_SEL_W] = (kidx == {BD_MTX_K_W{1'b1}}) ?
            BD_MTX_SEL_PAD_LAST : (BD_MTX_SEL_SEG + {{(BD_MTX_FIX_SEL_W - BD_MTX_K_W) {1'b0}}, kidx});
      end else begin
        nd_c[BD_MTX_CNT_W*s+:BD_MTX_CNT_W] =
            {{(BD_MTX_CNT_W - BD_MTX_BYTES_W + NB_W) {1'b0}}, whole_words} +
            {{(BD_MTX_CNT_W - 1) {1'b0}}, rest_bytes >= FCS_REST};
        nbytes_c[NB_W*s+:NB_W] = rest_bytes + FCS_REST;
        fpos_c[BD_MTX_FPOS_W*s+:BD_MTX_FPOS_W] = {
          {(BD_MTX_FPOS_W - BD_MTX_BYTES_W) {1'b0}}, mbytes
        };
        sel_c[BD_MTX_FIX_SEL_W*s+:BD_MTX_FIX_SEL_W] = BD_MTX_SEL_SEG - mbytes;
      end
      if (!end_c[s]) begin
        nd_c[BD_MTX_CNT_W*s+:BD_MTX_CNT_W] = bd_mtx_in_use_s1[s] ? SEG_WORDS : {BD_MTX_CNT_W{1'b0}};
      end
      if (!bd_mtx_in_valid_s1) nd_c[BD_MTX_CNT_W*s+:BD_MTX_CNT_W] = {BD_MTX_CNT_W{1'b0}};

      // End word type
      case (bd_mtx_in_kind_s1[BD_MTX_KIND_W*s+:BD_MTX_KIND_W])
        BD_MTX_END_TERM:
        type_c[BD_MTX_TYPE_W*s+:BD_MTX_TYPE_W] = BD_T_TERM0 +
            {{(BD_MTX_TYPE_W - NB_W) {1'b0}}, nbytes_c[NB_W*s+:NB_W]};
        BD_MTX_END_ABORT: type_c[BD_MTX_TYPE_W*s+:BD_MTX_TYPE_W] = BD_T_ABORT;
        default: type_c[BD_MTX_TYPE_W*s+:BD_MTX_TYPE_W] = BD_T_ERROR;
      endcase

      // Words before any idle
      base_c[BD_MTX_CNT_W*s+:BD_MTX_CNT_W] = nd_c[BD_MTX_CNT_W*s+:BD_MTX_CNT_W] +
          {{(BD_MTX_CNT_W - 1) {1'b0}}, first_c[s]} + {{(BD_MTX_CNT_W - 1) {1'b0}}, end_c[s]};

      // Padded length with FCS, and its size bin
      flen = bd_mtx_in_len_s1[BD_MTX_LEN_W*s+:BD_MTX_LEN_W];
      if (flen < BD_MTX_LEN_PAD) flen = BD_MTX_LEN_PAD;
      flen = flen + BD_MTX_LEN_FCS;
      flen_c[BD_MTX_LEN_W*s+:BD_MTX_LEN_W] = flen;
      bin_c[BD_MTX_BINS*s+:BD_MTX_BINS] = {
        flen >= BD_MTX_BIN_1519,
        (flen >= BD_MTX_BIN_1024) && (flen < BD_MTX_BIN_1519),
        (flen >= BD_MTX_BIN_512) && (flen < BD_MTX_BIN_1024),
        (flen >= BD_MTX_BIN_256) && (flen < BD_MTX_BIN_512),
        (flen >= BD_MTX_BIN_128) && (flen < BD_MTX_BIN_256),
        (flen > BD_MTX_BIN_64) && (flen < BD_MTX_BIN_128),
        flen == BD_MTX_BIN_64
      };
    end
  end

  // Pick the two frame ends of the beat. The client bus carries at most two
  // ends a beat, and a cut frame ends in place of its own end mark, so the
  // lowest and the remaining end are all there is.
  wire [SEGS-1:0] end_lo = end_c & (~end_c + {{(SEGS - 1) {1'b0}}, 1'b1});
  wire [SEGS-1:0] end_hi = end_c & ~end_lo;
  wire has_lo = |end_lo;
  wire has_hi = |end_hi;

  reg [NB_W-1:0] nbytes_lo;
  reg [NB_W-1:0] nbytes_hi;
  reg [BD_MTX_SEG_IDX_W-1:0] seg_lo;
  reg [BD_MTX_SEG_IDX_W-1:0] seg_hi;
  reg [SEGS-1:0] below_lo;
  reg [SEGS-1:0] below_hi;
  always @(*) begin
    nbytes_lo = {NB_W{1'b0}};
    nbytes_hi = {NB_W{1'b0}};
    seg_lo    = {BD_MTX_SEG_IDX_W{1'b0}};
    seg_hi    = {BD_MTX_SEG_IDX_W{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      nbytes_lo = nbytes_lo | (nbytes_c[NB_W*s+:NB_W] & {NB_W{end_lo[s]}});
      nbytes_hi = nbytes_hi | (nbytes_c[NB_W*s+:NB_W] & {NB_W{end_hi[s]}});
      seg_lo    = seg_lo | (s[BD_MTX_SEG_IDX_W-1:0] & {BD_MTX_SEG_IDX_W{end_lo[s]}});
      seg_hi    = seg_hi | (s[BD_MTX_SEG_IDX_W-1:0] & {BD_MTX_SEG_IDX_W{end_hi[s]}});
    end
    // Segments past each end
    below_lo = {end_lo[SEGS-2:0], 1'b0};
    below_hi = {end_hi[SEGS-2:0], 1'b0};
    for (s = 1; s < SEGS; s = s + 1) begin
      below_lo[s] = below_lo[s] | below_lo[s-1];
      below_hi[s] = below_hi[s] | below_hi[s-1];
    end
  end

  // Deficit idle count, first end then second
  wire [BD_MTX_DIC_SUM_W-1:0] dsum_lo = {{DIC_PAD{1'b0}}, dic} + DIC_BASE + {{DIC_PAD{1'b0}}, nbytes_lo};
  wire [BD_MTX_IDLE_W-1:0] idles_lo_all = has_lo ? dsum_lo[BD_MTX_DIC_SUM_W-1:BD_MTX_DIC_W] :
      {BD_MTX_IDLE_W{1'b0}};
  wire [BD_MTX_DIC_W-1:0] dic_mid = has_lo ? dsum_lo[BD_MTX_DIC_W-1:0] : dic;
  wire [BD_MTX_DIC_SUM_W-1:0] dsum_hi = {{DIC_PAD{1'b0}}, dic_mid} + DIC_BASE + {{DIC_PAD{1'b0}}, nbytes_hi};
  wire [BD_MTX_IDLE_W-1:0] idles_hi_all = has_hi ? dsum_hi[BD_MTX_DIC_SUM_W-1:BD_MTX_DIC_W] :
      {BD_MTX_IDLE_W{1'b0}};
  wire [BD_MTX_DIC_W-1:0] dic_n = has_hi ? dsum_hi[BD_MTX_DIC_W-1:0] : dic_mid;

  // Share the IDLE words with waiting messages: one in two pays the debt above
  // the share level, one in four below it, and all of them while nothing waits.
  // The filler words of the beat just sent are counted first.
  wire [BD_MTX_DEBT_W:0] debt_all = {1'b0, debt_mk} + {1'b0, debt_slot};
  wire share_half = debt_all > {1'b0, BD_MTX_DEBT_SHARE};
  wire [BD_MTX_SHARE_W-1:0] share_fill = share + filler_words[BD_MTX_SHARE_W-1:0];
  wire [BD_MTX_SHARE_W-1:0] share_lo1 = share_fill + 1'b1;
  wire [BD_MTX_SHARE_W-1:0] share_mid = share_fill + idles_lo_all;
  wire [BD_MTX_SHARE_W-1:0] share_hi1 = share_mid + 1'b1;
  wire [BD_MTX_SHARE_W-1:0] share_n = bd_pcs_msg_wait ? (share_mid + idles_hi_all) : share;
  wire pay_lo0 = share_half ? share_fill[0] : (&share_fill);
  wire pay_lo1 = share_half ? share_lo1[0] : (&share_lo1);
  wire pay_hi0 = share_half ? share_mid[0] : (&share_mid);
  wire pay_hi1 = share_half ? share_hi1[0] : (&share_hi1);
  wire [BD_MTX_IDLE_W-1:0] share_lo = {{IDLE_PAD{1'b0}}, (idles_lo_all != {BD_MTX_IDLE_W{1'b0}}) && pay_lo0} +
      {{IDLE_PAD{1'b0}}, (idles_lo_all == IDLE_PAIR) && pay_lo1};
  wire [BD_MTX_IDLE_W-1:0] share_hi = {{IDLE_PAD{1'b0}}, (idles_hi_all != {BD_MTX_IDLE_W{1'b0}}) && pay_hi0} +
      {{IDLE_PAD{1'b0}}, (idles_hi_all == IDLE_PAIR) && pay_hi1};

  // Count the paying filler words. Words at share counts 3 pay one in four and
  // words at odd counts one in two, as for the words above.
  wire [BD_MTX_FILLER_W-1:0] fill_quarter = filler_words + {{FILL_SHARE_PAD{1'b0}}, share};
  wire [BD_MTX_FILLER_W-1:0] fill_half = filler_words + {{(BD_MTX_FILLER_W - 1) {1'b0}}, share[0]};
  wire [BD_MTX_FILLER_W-1:0] share_fill_words = share_half ? (fill_half >> 1) : (fill_quarter >> 2);

  // Pay the debt for both values of the message wait, which leaves a PCS
  // register late in the cycle, and select the result at the registers
  genvar w;
  generate
    for (w = 0; w < 2; w = w + 1) begin : g_pay
      wire waiting = w != 0;
      wire [BD_MTX_IDLE_W-1:0] offer_lo = waiting ? share_lo : idles_lo_all;
      wire [BD_MTX_IDLE_W-1:0] offer_hi = waiting ? share_hi : idles_hi_all;
      wire [BD_MTX_FILLER_W-1:0] offer_fill = waiting ? share_fill_words : filler_words;

      // Pay the offered IDLE words up to the debt, deleting words of the gaps first
      wire [BD_MTX_IDLE_W-1:0] paid_lo = (debt_all >= {{DEBT_PAD{1'b0}}, offer_lo}) ? offer_lo :
          debt_all[BD_MTX_IDLE_W-1:0];
      wire [BD_MTX_DEBT_W:0] debt_mid = debt_all - {{DEBT_PAD{1'b0}}, paid_lo};
      wire [BD_MTX_IDLE_W-1:0] paid_hi = (debt_mid >= {{DEBT_PAD{1'b0}}, offer_hi}) ? offer_hi :
          debt_mid[BD_MTX_IDLE_W-1:0];
      wire [BD_MTX_IDLE_W-1:0] idles_lo = idles_lo_all - paid_lo;
      wire [BD_MTX_IDLE_W-1:0] idles_hi = idles_hi_all - paid_hi;

      // Marker debt is paid first, then slot debt
      wire [BD_MTX_PAID_W-1:0] offer_beat = {{BEAT_PAD{1'b0}}, offer_lo} + {{BEAT_PAD{1'b0}}, offer_hi} +
          {{FILL_PAD{1'b0}}, offer_fill};
      wire [BD_MTX_PAID_W-1:0] paid_beat = (debt_all >= {{(DEBT_PAD - BEAT_PAD) {1'b0}}, offer_beat}) ?
          offer_beat : debt_all[BD_MTX_PAID_W-1:0];
      wire [BD_MTX_PAID_W-1:0] paid_mk = (debt_mk >= {{MARK_PAD{1'b0}}, paid_beat}) ? paid_beat :
          debt_mk[BD_MTX_PAID_W-1:0];
      wire [BD_MTX_PAID_W-1:0] paid_slot = paid_beat - paid_mk;

      // Add new debt, saturating
      wire [BD_MTX_DEBT_W:0] mk_sum = {1'b0, debt_mk - {{MARK_PAD{1'b0}}, paid_mk}} +
          (bd_lane_mk_debt ? {1'b0, BD_MTX_DEBT_STEP} : {(BD_MTX_DEBT_W + 1) {1'b0}});
      wire [BD_MTX_DEBT_W:0] slot_sum = {1'b0, debt_slot - {{MARK_PAD{1'b0}}, paid_slot}} +
          (slot_debt ? {1'b0, BD_MTX_DEBT_SLOT} : {(BD_MTX_DEBT_W + 1) {1'b0}});
      wire [BD_MTX_DEBT_W-1:0] debt_mk_n = mk_sum[BD_MTX_DEBT_W] ? BD_MTX_DEBT_MAX : mk_sum[BD_MTX_DEBT_W-1:0];
      wire [BD_MTX_DEBT_W-1:0] debt_slot_n = slot_sum[BD_MTX_DEBT_W] ? BD_MTX_DEBT_MAX :
          slot_sum[BD_MTX_DEBT_W-1:0];
      wire slot_owed_n = debt_slot_n >= BD_MTX_SLOT_OWED;
    end
  endgenerate

  // Select the payment by the message wait
  wire [BD_MTX_IDLE_W-1:0] idles_lo = bd_pcs_msg_wait ? g_pay[1].idles_lo : g_pay[0].idles_lo;
  wire [BD_MTX_IDLE_W-1:0] idles_hi = bd_pcs_msg_wait ? g_pay[1].idles_hi : g_pay[0].idles_hi;
  wire [BD_MTX_PAID_W-1:0] paid_mk = bd_pcs_msg_wait ? g_pay[1].paid_mk : g_pay[0].paid_mk;
  wire [BD_MTX_DEBT_W-1:0] debt_mk_n = bd_pcs_msg_wait ? g_pay[1].debt_mk_n : g_pay[0].debt_mk_n;
  wire [BD_MTX_DEBT_W-1:0] debt_slot_n = bd_pcs_msg_wait ? g_pay[1].debt_slot_n : g_pay[0].debt_slot_n;
  wire slot_owed_n = bd_pcs_msg_wait ? g_pay[1].slot_owed_n : g_pay[0].slot_owed_n;

  // Prefix sum of the words before idles, as a three-level tree
  wire [BD_MTX_OFF_W-1:0] b[0:SEGS-1];
  genvar g;
  generate
    for (g = 0; g < SEGS; g = g + 1) begin : g_base
      assign b[g] = {{(BD_MTX_OFF_W - BD_MTX_CNT_W) {1'b0}}, base_c[BD_MTX_CNT_W*g+:BD_MTX_CNT_W]};
    end
  endgenerate
  wire [BD_MTX_OFF_W-1:0] p01 = b[0] + b[1];
  wire [BD_MTX_OFF_W-1:0] p23 = b[2] + b[3];
  wire [BD_MTX_OFF_W-1:0] p45 = b[4] + b[5];
  wire [BD_MTX_OFF_W-1:0] p67 = b[6] + b[7];
  wire [BD_MTX_OFF_W-1:0] p02 = p01 + b[2];
  wire [BD_MTX_OFF_W-1:0] p03 = p01 + p23;
  wire [BD_MTX_OFF_W-1:0] p46 = p45 + b[6];
  wire [BD_MTX_OFF_W-1:0] p47 = p45 + p67;
  wire [BD_MTX_OFF_W*SEGS-1:0] prefix = {
    p03 + p46, p03 + p45, p03 + b[4], p03, p02, p01, b[0], {BD_MTX_OFF_W{1'b0}}
  };
  wire [BD_MTX_OFF_W-1:0] total_base = p03 + p47;

  // Offsets with the idles of earlier ends added
  reg [SEGS*BD_MTX_OFF_W-1:0] off_c;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      off_c[BD_MTX_OFF_W*s+:BD_MTX_OFF_W] = prefix[BD_MTX_OFF_W*s+:BD_MTX_OFF_W] +
          ({{OFF_PAD{1'b0}}, idles_lo} & {BD_MTX_OFF_W{below_lo[s]}}) +
          ({{OFF_PAD{1'b0}}, idles_hi} & {BD_MTX_OFF_W{below_hi[s]}});
    end
  end
  wire [BD_MTX_OFF_W-1:0] total_c = total_base + {{OFF_PAD{1'b0}}, idles_lo} + {{OFF_PAD{1'b0}}, idles_hi};

  // FCS fix-ups for good ends
  wire [BD_MTX_FIXES-1:0] fix_valid_c = {has_hi & |(end_hi & term_c), |(end_lo & term_c)};
  reg [BD_MTX_FPOS_W-1:0] fpos_lo;
  reg [BD_MTX_FPOS_W-1:0] fpos_hi;
  reg [BD_MTX_FIX_SEL_W-1:0] sel_lo;
  reg [BD_MTX_FIX_SEL_W-1:0] sel_hi;
  reg first_lo;
  reg first_hi;
  always @(*) begin
    fpos_lo  = {BD_MTX_FPOS_W{1'b0}};
    fpos_hi  = {BD_MTX_FPOS_W{1'b0}};
    sel_lo   = {BD_MTX_FIX_SEL_W{1'b0}};
    sel_hi   = {BD_MTX_FIX_SEL_W{1'b0}};
    first_lo = 1'b0;
    first_hi = 1'b0;
    for (s = 0; s < SEGS; s = s + 1) begin
      fpos_lo = fpos_lo | (fpos_c[BD_MTX_FPOS_W*s+:BD_MTX_FPOS_W] & {BD_MTX_FPOS_W{end_lo[s]}});
      fpos_hi = fpos_hi | (fpos_c[BD_MTX_FPOS_W*s+:BD_MTX_FPOS_W] & {BD_MTX_FPOS_W{end_hi[s]}});
      sel_lo   = sel_lo | (sel_c[BD_MTX_FIX_SEL_W*s+:BD_MTX_FIX_SEL_W] & {BD_MTX_FIX_SEL_W{end_lo[s]}});
      sel_hi   = sel_hi | (sel_c[BD_MTX_FIX_SEL_W*s+:BD_MTX_FIX_SEL_W] & {BD_MTX_FIX_SEL_W{end_hi[s]}});
      first_lo = first_lo | (first_c[s] & end_lo[s]);
      first_hi = first_hi | (first_c[s] & end_hi[s]);
    end
  end

  // Tags of stamped starts, at most two a beat
  wire [SEGS-1:0] ts_all = first_c & bd_mtx_in_ts_s1;
  wire [SEGS-1:0] ts_lo = ts_all & (~ts_all + {{(SEGS - 1) {1'b0}}, 1'b1});
  wire [SEGS-1:0] ts_hi = ts_all & ~ts_lo;
  reg [BD_MTX_TAG_ENTRY_W-1:0] tag_lo;
  reg [BD_MTX_TAG_ENTRY_W-1:0] tag_hi;
  always @(*) begin
    tag_lo = {BD_MTX_TAG_ENTRY_W{1'b0}};
    tag_hi = {BD_MTX_TAG_ENTRY_W{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      tag_lo = tag_lo | ({bd_mtx_in_replay_s1[BD_REPLAY_W*s+:BD_REPLAY_W],
                          bd_mtx_in_tag_s1[BD_MTX_TAG_W*s+:BD_MTX_TAG_W]} &
                         {BD_MTX_TAG_ENTRY_W{ts_lo[s]}});
      tag_hi = tag_hi | ({bd_mtx_in_replay_s1[BD_REPLAY_W*s+:BD_REPLAY_W],
                          bd_mtx_in_tag_s1[BD_MTX_TAG_W*s+:BD_MTX_TAG_W]} &
                         {BD_MTX_TAG_ENTRY_W{ts_hi[s]}});
    end
  end

  // Statistics of the ends. Every end but an abort takes a size bin, because
  // an aborted frame is sent again.
  wire [SEGS-1:0] abort_end;
  genvar a;
  generate
    for (a = 0; a < SEGS; a = a + 1) begin : g_abort_end
      assign abort_end[a] = bd_mtx_in_kind_s1[BD_MTX_KIND_W*a+:BD_MTX_KIND_W] == BD_MTX_END_ABORT;
    end
  endgenerate
  wire [SEGS-1:0] binned_c = end_c & ~abort_end;
  reg [BD_MTX_LEN_W-1:0] flen_lo;
  reg [BD_MTX_LEN_W-1:0] flen_hi;
  reg [BD_MTX_EV_BINS_W-1:0] bins_c;
  reg [BD_MTX_EV_W-1:0] frames_c;
  reg [BD_MTX_EV_W-1:0] err_c;
  reg [BD_MTX_EV_W-1:0] over_c;
  reg [BD_MTX_EV_W-1:0] drop_c;
  reg [BD_MTX_EV_W-1:0] abort_c;
  integer bin;
  always @(*) begin
    flen_lo  = {BD_MTX_LEN_W{1'b0}};
    flen_hi  = {BD_MTX_LEN_W{1'b0}};
    bins_c   = {BD_MTX_EV_BINS_W{1'b0}};
    frames_c = {BD_MTX_EV_W{1'b0}};
    err_c    = {BD_MTX_EV_W{1'b0}};
    over_c   = {BD_MTX_EV_W{1'b0}};
    drop_c   = {BD_MTX_EV_W{1'b0}};
    abort_c  = {BD_MTX_EV_W{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      flen_lo  = flen_lo | (flen_c[BD_MTX_LEN_W*s+:BD_MTX_LEN_W] & {BD_MTX_LEN_W{end_lo[s] & term_c[s]}});
      flen_hi  = flen_hi | (flen_c[BD_MTX_LEN_W*s+:BD_MTX_LEN_W] & {BD_MTX_LEN_W{end_hi[s] & term_c[s]}});
      frames_c = frames_c + {{EV_PAD{1'b0}}, term_c[s]};
      err_c = err_c + {{EV_PAD{1'b0}}, end_c[s] & bd_mtx_in_ev_err_s1[s]};
      over_c = over_c + {{EV_PAD{1'b0}}, end_c[s] & bd_mtx_in_ev_over_s1[s]};
      abort_c = abort_c + {{EV_PAD{1'b0}}, end_c[s] & bd_mtx_in_ev_abort_s1[s]};
      drop_c = drop_c + {{EV_PAD{1'b0}}, bd_mtx_in_valid_s1 & bd_mtx_in_ev_drop_s1[s]};
      for (bin = 0; bin < BD_MTX_BINS; bin = bin + 1) begin
        bins_c[BD_MTX_EV_W*bin+:BD_MTX_EV_W] = bins_c[BD_MTX_EV_W*bin+:BD_MTX_EV_W] +
            {{EV_PAD{1'b0}}, binned_c[s] & bin_c[BD_MTX_BINS*s+bin]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dic                       <= {BD_MTX_DIC_W{1'b0}};
      debt_mk                   <= {BD_MTX_DEBT_W{1'b0}};
      debt_slot                 <= {BD_MTX_DEBT_W{1'b0}};
      share                     <= {BD_MTX_SHARE_W{1'b0}};
      bd_mtx_slot_owed          <= 1'b0;
      bd_mtx_group_valid_s2     <= 1'b0;
      bd_mtx_group_first_s2     <= {SEGS{1'b0}};
      bd_mtx_group_mark_s2      <= {SEGS{1'b0}};
      bd_mtx_group_nd_s2        <= {(SEGS * BD_MTX_CNT_W) {1'b0}};
      bd_mtx_group_end_s2       <= {SEGS{1'b0}};
      bd_mtx_group_off_s2       <= {(SEGS * BD_MTX_OFF_W) {1'b0}};
      bd_mtx_group_total_s2     <= {BD_MTX_OFF_W{1'b0}};
      bd_mtx_group_fix_valid_s2 <= {BD_MTX_FIXES{1'b0}};
      bd_mtx_group_fix_seg_s2   <= {(BD_MTX_FIXES * BD_MTX_SEG_IDX_W) {1'b0}};
      bd_mtx_group_fix_sel_s2   <= {(BD_MTX_FIXES * BD_MTX_FIX_SEL_W) {1'b0}};
      bd_mtx_group_fix_word_s2  <= {(BD_MTX_FIXES * BD_MTX_OFF_W) {1'b0}};
      bd_mtx_group_fix_byte_s2  <= {(BD_MTX_FIXES * BD_MTX_FIX_BYTE_W) {1'b0}};
      bd_mtx_group_tag_push     <= {BD_MTX_FIXES{1'b0}};
      bd_mtx_group_tag          <= {(BD_MTX_FIXES * BD_MTX_TAG_ENTRY_W) {1'b0}};
      bd_mtx_ev_frames          <= {BD_MTX_EV_W{1'b0}};
      bd_mtx_ev_bytes           <= {BD_MTX_EV_BYTES_W{1'b0}};
      bd_mtx_ev_err             <= {BD_MTX_EV_W{1'b0}};
      bd_mtx_ev_oversize        <= {BD_MTX_EV_W{1'b0}};
      bd_mtx_ev_drop            <= {BD_MTX_EV_W{1'b0}};
      bd_mtx_ev_abort           <= {BD_MTX_EV_W{1'b0}};
      bd_mtx_ev_bins            <= {BD_MTX_EV_BINS_W{1'b0}};
      bd_mtx_ev_debt_paid       <= {BD_MTX_PAID_W{1'b0}};
    end else begin
      dic <= dic_n;
      debt_mk <= debt_mk_n;
      debt_slot <= debt_slot_n;
      share <= share_n;
      bd_mtx_slot_owed <= slot_owed_n;
      bd_mtx_group_valid_s2 <= bd_mtx_in_valid_s1;
      bd_mtx_group_first_s2 <= first_c;
      bd_mtx_group_mark_s2 <= ts_all;
      bd_mtx_group_nd_s2 <= nd_c;
      bd_mtx_group_end_s2 <= end_c;
      bd_mtx_group_off_s2 <= off_c;
      bd_mtx_group_total_s2 <= total_c;
      bd_mtx_group_fix_valid_s2 <= fix_valid_c;
      bd_mtx_group_fix_seg_s2 <= {seg_hi, seg_lo};
      bd_mtx_group_fix_sel_s2 <= {sel_hi, sel_lo};
      bd_mtx_group_fix_word_s2 <= {
        {{(BD_MTX_OFF_W - 1) {1'b0}}, first_hi} + {{FIX_PAD{1'b0}}, fpos_hi[BD_MTX_FPOS_W-1:BD_MTX_FIX_BYTE_W]},
        {{(BD_MTX_OFF_W - 1) {1'b0}}, first_lo} + {{FIX_PAD{1'b0}}, fpos_lo[BD_MTX_FPOS_W-1:BD_MTX_FIX_BYTE_W]}
      };
      bd_mtx_group_fix_byte_s2 <= {fpos_hi[BD_MTX_FIX_BYTE_W-1:0], fpos_lo[BD_MTX_FIX_BYTE_W-1:0]};
      bd_mtx_group_tag_push <= {|ts_hi, |ts_lo};
      bd_mtx_group_tag <= {tag_hi, tag_lo};
      bd_mtx_ev_frames <= frames_c;
      bd_mtx_ev_bytes <= {{(BD_MTX_EV_BYTES_W - BD_MTX_LEN_W) {1'b0}}, flen_lo} +
          {{(BD_MTX_EV_BYTES_W - BD_MTX_LEN_W) {1'b0}}, flen_hi};
      bd_mtx_ev_err <= err_c;
      bd_mtx_ev_oversize <= over_c;
      bd_mtx_ev_drop <= drop_c;
      bd_mtx_ev_abort <= abort_c;
      bd_mtx_ev_bins <= bins_c;
      bd_mtx_ev_debt_paid <= paid_mk;
    end
  end

  // Segment data and start fields need no reset
  always @(posedge clk) begin
    bd_mtx_group_data_s2  <= bd_mtx_in_data_s1;
    bd_mtx_group_start_s2 <= start_c;
    bd_mtx_group_type_s2  <= type_c;
  end

endmodule
