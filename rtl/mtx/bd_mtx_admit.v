// MAC transmit input stage and admission

module bd_mtx_admit (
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
    bd_pcs_slot_req,
    bd_pcs_slot_notice,
    bd_mtx_slot_debt,
    bd_mtx_group_valid_s2,
    bd_mtx_group_total_s2,
    bd_mtx_merge_valid_s3,
    bd_mtx_merge_count_s3,
    bd_mtx_fifo_fill,
    bd_mtx_fifo_req,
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
    bd_mtx_in_crc_data_s1,
    bd_mtx_tx_empty
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEGS = BD_MTX_SEGS;
  localparam integer SLOT_DATA = BD_WORDS_PER_BEAT - BD_BLOCKS_PER_BEAT;

  // Words a beat can add for each frame edge: a start word, an end word and
  // two idles, and six pad words for a short frame
  localparam [BD_MTX_OFF_W-1:0] BOUND_START = 1;
  localparam [BD_MTX_OFF_W-1:0] BOUND_END = 3;
  localparam [BD_MTX_OFF_W-1:0] BOUND_SHORT = 6;

  // SLOT words of a NACK, and of one slot beat
  localparam [BD_MTX_OFF_W-1:0] SLOT_ROOM_FULL = BD_NACK_COPIES[BD_MTX_OFF_W-1:0];
  localparam [BD_MTX_OFF_W-1:0] SLOT_BEAT_WORDS = BD_BLOCKS_PER_BEAT[BD_MTX_OFF_W-1:0];
  localparam [BD_MTX_OFF_W-1:0] SLOT_RAMP = BD_MTX_SLOT_RAMP[BD_MTX_OFF_W-1:0];
  localparam [BD_MTX_OFF_W-1:0] SLOT_CAP = BD_MTX_SLOT_CAP[BD_MTX_OFF_W-1:0];

  input wire clk;
  input wire rst_n;

  // client bus
  input wire tx_valid;
  output wire tx_ready;
  input wire [BD_MTX_DATA_W-1:0] tx_data;
  input wire [SEGS-1:0] tx_sop;
  input wire [SEGS-1:0] tx_eop;
  input wire [SEGS-1:0] tx_err;
  input wire [BD_MTX_EMPTY_W-1:0] tx_empty;
  input wire [BD_MTX_CLASSES_W-1:0] tx_class;
  input wire [SEGS-1:0] tx_ts_req;
  input wire [BD_MTX_TAGS_W-1:0] tx_ts_tag;
  input wire [BD_MTX_SEQS_W-1:0] bd_llr_seq;
  input wire [BD_MTX_REPLAYS_W-1:0] bd_llr_replay;
  input wire bd_llr_tx_link;

  // link state and requests
  input wire link_up;
  input wire bd_cdc_remote_fault;
  input wire bd_llr_abort;
  input wire bd_llr_purge;

  // slot request, its notice, and the slot beat just formed
  input wire bd_pcs_slot_req;
  input wire bd_pcs_slot_notice;
  input wire bd_mtx_slot_debt;

  // words in the later stages
  input wire bd_mtx_group_valid_s2;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_group_total_s2;
  input wire bd_mtx_merge_valid_s3;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_merge_count_s3;
  input wire [BD_MTX_FIFO_AW:0] bd_mtx_fifo_fill;
  input wire bd_mtx_fifo_req;

  // beat for grouping, next cycle
  output wire bd_mtx_in_valid_s1;
  output wire [BD_MTX_DATA_W-1:0] bd_mtx_in_data_s1;
  output wire [SEGS-1:0] bd_mtx_in_use_s1;
  output wire [SEGS-1:0] bd_mtx_in_sop_s1;
  output wire [SEGS-1:0] bd_mtx_in_end_s1;
  output wire [SEGS*BD_MTX_KIND_W-1:0] bd_mtx_in_kind_s1;
  output wire [SEGS*BD_MTX_BYTES_W-1:0] bd_mtx_in_bytes_s1;
  output wire [SEGS-1:0] bd_mtx_in_short_s1;
  output wire [SEGS*BD_MTX_K_W-1:0] bd_mtx_in_k_s1;
  output wire [BD_MTX_LENS_W-1:0] bd_mtx_in_len_s1;
  output wire [BD_MTX_CLASSES_W-1:0] bd_mtx_in_class_s1;
  output wire [BD_MTX_SEQS_W-1:0] bd_mtx_in_seq_s1;
  output wire [BD_MTX_REPLAYS_W-1:0] bd_mtx_in_replay_s1;
  output wire [SEGS-1:0] bd_mtx_in_ts_s1;
  output wire [BD_MTX_TAGS_W-1:0] bd_mtx_in_tag_s1;
  output wire [SEGS-1:0] bd_mtx_in_ev_err_s1;
  output wire [SEGS-1:0] bd_mtx_in_ev_over_s1;
  output wire [SEGS-1:0] bd_mtx_in_ev_drop_s1;
  output wire [SEGS-1:0] bd_mtx_in_ev_abort_s1;
  output wire [BD_MTX_DATA_W-1:0] bd_mtx_in_crc_data_s1;

  // no beat or word left in any stage
  output reg bd_mtx_tx_empty;

  // Input stage
  wire bd_mtx_space_ok;
  wire bd_mtx_in_busy;

  bd_mtx_in u_in (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tx_valid             (tx_valid),
      .tx_ready             (tx_ready),
      .tx_data              (tx_data),
      .tx_sop               (tx_sop),
      .tx_eop               (tx_eop),
      .tx_err               (tx_err),
      .tx_empty             (tx_empty),
      .tx_class             (tx_class),
      .tx_ts_req            (tx_ts_req),
      .tx_ts_tag            (tx_ts_tag),
      .bd_llr_seq           (bd_llr_seq),
      .bd_llr_replay        (bd_llr_replay),
      .bd_llr_tx_link       (bd_llr_tx_link),
      .link_up              (link_up),
      .bd_cdc_remote_fault  (bd_cdc_remote_fault),
      .bd_llr_abort         (bd_llr_abort),
      .bd_llr_purge         (bd_llr_purge),
      .bd_mtx_space_ok      (bd_mtx_space_ok),
      .bd_mtx_in_busy       (bd_mtx_in_busy),
      .bd_mtx_in_valid_s1   (bd_mtx_in_valid_s1),
      .bd_mtx_in_data_s1    (bd_mtx_in_data_s1),
      .bd_mtx_in_use_s1     (bd_mtx_in_use_s1),
      .bd_mtx_in_sop_s1     (bd_mtx_in_sop_s1),
      .bd_mtx_in_end_s1     (bd_mtx_in_end_s1),
      .bd_mtx_in_kind_s1    (bd_mtx_in_kind_s1),
      .bd_mtx_in_bytes_s1   (bd_mtx_in_bytes_s1),
      .bd_mtx_in_short_s1   (bd_mtx_in_short_s1),
      .bd_mtx_in_k_s1       (bd_mtx_in_k_s1),
      .bd_mtx_in_len_s1     (bd_mtx_in_len_s1),
      .bd_mtx_in_class_s1   (bd_mtx_in_class_s1),
      .bd_mtx_in_seq_s1     (bd_mtx_in_seq_s1),
      .bd_mtx_in_replay_s1  (bd_mtx_in_replay_s1),
      .bd_mtx_in_ts_s1      (bd_mtx_in_ts_s1),
      .bd_mtx_in_tag_s1     (bd_mtx_in_tag_s1),
      .bd_mtx_in_ev_err_s1  (bd_mtx_in_ev_err_s1),
      .bd_mtx_in_ev_over_s1 (bd_mtx_in_ev_over_s1),
      .bd_mtx_in_ev_drop_s1 (bd_mtx_in_ev_drop_s1),
      .bd_mtx_in_ev_abort_s1(bd_mtx_in_ev_abort_s1),
      .bd_mtx_in_crc_data_s1(bd_mtx_in_crc_data_s1)
  );

  // Bound the words of the beat in the count stage without counting them: two
  // words a segment plus the edge words. A beat has at most two of each edge.
  wire [SEGS-1:0] first = bd_mtx_in_sop_s1 & bd_mtx_in_use_s1 & {SEGS{bd_mtx_in_valid_s1}};
  wire [SEGS-1:0] last = bd_mtx_in_end_s1 & bd_mtx_in_use_s1 & {SEGS{bd_mtx_in_valid_s1}};
  wire [SEGS-1:0] short_end = last & bd_mtx_in_short_s1;
  wire [1:0] starts = {
    (first & (first - {{(SEGS - 1) {1'b0}}, 1'b1})) != {SEGS{1'b0}}, first != {SEGS{1'b0}}
  };
  wire [1:0] ends = {
    (last & (last - {{(SEGS - 1) {1'b0}}, 1'b1})) != {SEGS{1'b0}}, last != {SEGS{1'b0}}
  };
  wire [1:0] shorts = {
    (short_end & (short_end - {{(SEGS - 1) {1'b0}}, 1'b1})) != {SEGS{1'b0}},
    short_end != {SEGS{1'b0}}
  };
  wire [BD_MTX_OFF_W-1:0] group_bound = !bd_mtx_in_valid_s1 ? {BD_MTX_OFF_W{1'b0}} :
      BD_WORDS_PER_BEAT[BD_MTX_OFF_W-1:0] +
      (BOUND_START & {BD_MTX_OFF_W{starts[0]}}) + (BOUND_START & {BD_MTX_OFF_W{starts[1]}}) +
      (BOUND_END & {BD_MTX_OFF_W{ends[0]}}) + (BOUND_END & {BD_MTX_OFF_W{ends[1]}}) +
      (BOUND_SHORT & {BD_MTX_OFF_W{shorts[0]}}) + (BOUND_SHORT & {BD_MTX_OFF_W{shorts[1]}});

  // Reserve the SLOT words of a NACK against the admission room. A NACK holds
  // the request through eight slot beats, each of which takes four words less
  // from the buffer, so a frame admitted at the full room would wait longer.
  // Only the slot beats ahead of a frame's START delay it, and at most six of
  // them pass before a START admitted at the full room leaves, so no more than
  // 24 words are held back. The reservation rises by four words in each cycle
  // of the notice that the PCS gives before the request. Holding back more, or
  // all of it at once, left the word buffer too short to cover the three stages
  // in front of it, so it sent filler IDLE words while the client's frames
  // waited upstream. The MAC cannot tell a NACK from a one-beat request, so
  // every request reserves its words, less four a cycle after each slot beat.
  reg [BD_MTX_OFF_W-1:0] slot_left;
  reg [BD_MTX_OFF_W-1:0] notice_room;
  wire [BD_MTX_OFF_W-1:0] request_room = (slot_left > SLOT_CAP) ? SLOT_CAP : slot_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_left <= SLOT_ROOM_FULL;
    else if (!bd_pcs_slot_req) slot_left <= SLOT_ROOM_FULL;
    else if (bd_mtx_slot_debt && (slot_left != {BD_MTX_OFF_W{1'b0}}))
      slot_left <= slot_left - SLOT_BEAT_WORDS;
  end

  // Raise the notice reservation step by step up to the cap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) notice_room <= SLOT_RAMP;
    else if (!bd_pcs_slot_notice) notice_room <= SLOT_RAMP;
    else if (notice_room < SLOT_CAP) notice_room <= notice_room + SLOT_RAMP;
  end

  // Admit a beat only when its worst case fits behind the words in flight.
  // The beat in the count stage enters with a bound on its words, so that no
  // count logic sits in front of the admission decision. The words that the
  // line takes in this cycle are left out, because they are gone before the
  // beat reaches the buffer. Counting them too held the client back with the
  // buffer half empty, so runs of short frames drained it into filler words.
  // The limit stays eight words under the buffer room because every word in
  // flight adds to the TX latency. With the full room, a START that waited
  // behind a full buffer through a marker beat reached the lanes after 25
  // cycles, and sixteen words less let runs of short frames drain it.
  localparam integer SUM_W = BD_MTX_FIFO_AW + 2;
  localparam integer OFF_PAD = SUM_W - BD_MTX_OFF_W;
  localparam integer LATENCY_ROOM = 8;
  localparam integer SPACE = BD_MTX_FIFO_DEPTH - BD_MTX_LIST_MAX - LATENCY_ROOM;
  localparam [SUM_W-1:0] LIMIT = SPACE[SUM_W-1:0];
  localparam integer SPACE_FULL = SPACE + BD_WORDS_PER_BEAT;
  localparam integer SPACE_SLOT = SPACE + SLOT_DATA;
  localparam [SUM_W-1:0] LIMIT_FULL = SPACE_FULL[SUM_W-1:0];
  localparam [SUM_W-1:0] LIMIT_SLOT = SPACE_SLOT[SUM_W-1:0];

  // The line takes up to sixteen words, twelve with a slot request, and the
  // fill minus that count must fit. The test is split into one on the other
  // words alone and one on the fill with the words the line can take added to
  // the limit, and it is worked out for both values of the slot request. The
  // fill, the counts and the request all arrive late in the cycle, and this
  // form puts the fill into a single sum with no saturating subtract before it.
  wire [SUM_W-1:0] bound = {{OFF_PAD{1'b0}}, group_bound};
  wire [SUM_W-1:0] total = {{OFF_PAD{1'b0}}, bd_mtx_group_total_s2};
  wire [SUM_W-1:0] count = {{OFF_PAD{1'b0}}, bd_mtx_merge_count_s3};
  wire [SUM_W-1:0] fill = {1'b0, bd_mtx_fifo_fill};
  wire [SUM_W-1:0] room_full = {{OFF_PAD{1'b0}}, notice_room & {BD_MTX_OFF_W{bd_pcs_slot_notice}}};
  wire [SUM_W-1:0] room_slot = {{OFF_PAD{1'b0}}, request_room};

  // Write each sum out whole, so that every one becomes a single adder tree
  wire [SUM_W-1:0] others_full = bound + total + count + room_full;
  wire [SUM_W-1:0] others_slot = bound + total + count + room_slot;
  wire [SUM_W-1:0] all_full = fill + bound + total + count + room_full;
  wire [SUM_W-1:0] all_slot = fill + bound + total + count + room_slot;
  wire fits_full = bd_mtx_fifo_req ? (others_full <= LIMIT) && (all_full <= LIMIT_FULL) : (all_full <= LIMIT);
  wire fits_slot = bd_mtx_fifo_req ? (others_slot <= LIMIT) && (all_slot <= LIMIT_SLOT) : (all_slot <= LIMIT);
  assign bd_mtx_space_ok = bd_pcs_slot_req ? fits_slot : fits_full;

  // Flag that no beat or word is left in any stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bd_mtx_tx_empty <= 1'b0;
    else
      bd_mtx_tx_empty <= !bd_mtx_in_busy && !bd_mtx_in_valid_s1 && !bd_mtx_group_valid_s2 &&
          !bd_mtx_merge_valid_s3 && (bd_mtx_fifo_fill == {(BD_MTX_FIFO_AW + 1) {1'b0}});
  end

endmodule
