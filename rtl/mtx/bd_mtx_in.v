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
    link_up,
    bd_cdc_remote_fault,
    bd_llr_abort,
    bd_mtx_space_ok,
    bd_mtx_in_take,
    bd_mtx_in_crc_data,
    bd_mtx_in_crc_sop,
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
    bd_mtx_in_ev_abort_s1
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

  // link state and requests
  input wire link_up;
  input wire bd_cdc_remote_fault;
  input wire bd_llr_abort;
  input wire bd_mtx_space_ok;

  // beat for the CRC, same cycle
  output reg bd_mtx_in_take;
  output reg [BD_MTX_DATA_W-1:0] bd_mtx_in_crc_data;
  output reg [BD_MTX_SEGS-1:0] bd_mtx_in_crc_sop;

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

  // Input buffer, two beats in flops
  reg  [BD_MTX_BEAT_W-1:0] buf_beat_0;
  reg  [BD_MTX_BEAT_W-1:0] buf_beat_1;
  reg  [              1:0] buf_count;
  reg                      buf_head;
  reg                      buf_tail;
  wire [BD_MTX_BEAT_W-1:0] live_beat;
  wire [BD_MTX_BEAT_W-1:0] sel_beat;
  wire                     accept;
  wire                     from_buf;
  wire                     push;
  wire                     pop;
  wire [              1:0] buf_count_next;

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
  // it follows exactly the beats buffered at that time. Once those are through,
  // an abort-only beat ends the open frame and holds back everything behind it.
  reg          f_in;
  reg          f_abort;
  reg  [  1:0] abort_wait;
  wire         abort_due = f_abort | bd_llr_abort;
  wire [  1:0] abort_ahead = bd_llr_abort ? buf_count : abort_wait;
  wire         abort_block = abort_due & (abort_ahead == 2'd0) & f_in;
  wire         abort_go = abort_block & bd_mtx_space_ok;

  assign accept = tx_valid & tx_ready;
  assign from_buf = (buf_count != 2'd0);
  assign sel_beat = !from_buf ? live_beat : buf_head ? buf_beat_1 : buf_beat_0;
  assign pop = from_buf & bd_mtx_space_ok & ~abort_block;
  assign push = accept & ~(~from_buf & bd_mtx_space_ok & ~abort_block);
  assign buf_count_next = buf_count + {1'b0, push} - {1'b0, pop};

  // Unpack the selected beat
  wire    [1023:0] sel_data = sel_beat[1023:0];
  wire    [   7:0] sel_sop = sel_beat[1031:1024];
  wire    [   7:0] sel_eop = sel_beat[1039:1032];
  wire    [   7:0] sel_err = sel_beat[1047:1040];
  wire    [  31:0] sel_empty = sel_beat[1079:1048];
  wire    [  23:0] sel_class = sel_beat[1103:1080];
  wire    [   7:0] sel_ts = sel_beat[1111:1104];
  wire    [ 127:0] sel_tag = sel_beat[1239:1112];
  wire    [  95:0] sel_seq = sel_beat[1335:1240];
  wire    [  15:0] sel_replay = sel_beat[1351:1336];
  wire             sel_valid = (from_buf | accept) & bd_mtx_space_ok & ~abort_block;

  // Track link state and client frame position
  reg              link_ok;
  reg              client_in_frame;
  reg              client_in_frame_next;
  integer          c;
  always @(*) begin
    client_in_frame_next = client_in_frame;
    if (accept) begin
      for (c = 0; c < BD_MTX_SEGS; c = c + 1) begin
        if (tx_sop[c]) client_in_frame_next = 1'b1;
        if (tx_eop[c]) client_in_frame_next = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_count       <= 2'd0;
      buf_head        <= 1'b0;
      buf_tail        <= 1'b0;
      tx_ready        <= 1'b0;
      link_ok         <= 1'b0;
      client_in_frame <= 1'b0;
    end else begin
      buf_count       <= buf_count_next;
      buf_head        <= buf_head ^ pop;
      buf_tail        <= buf_tail ^ push;
      link_ok         <= link_up & ~bd_cdc_remote_fault;
      client_in_frame <= client_in_frame_next;
      tx_ready        <= (buf_count_next < 2'd2) & (link_ok | client_in_frame_next);
    end
  end

  // Buffer data needs no reset
  always @(posedge clk) begin
    if (push && !buf_tail) buf_beat_0 <= live_beat;
    if (push && buf_tail) buf_beat_1 <= live_beat;
  end

  // Frame state
  reg     [BD_MTX_SEG_CNT_W-1:0] f_cnt;
  reg                            f_drop;
  reg                            f_err;

  reg     [BD_MTX_SEG_CNT_W-1:0] cnt_n;
  reg                            in_n;
  reg                            drop_n;
  reg                            err_n;
  reg                            starting;
  reg     [                 4:0] seg_bytes;
  reg     [    BD_MTX_LEN_W-1:0] total;
  reg     [                 7:0] use_c;
  reg     [                 7:0] sop_c;
  reg     [                 7:0] end_c;
  reg     [                15:0] kind_c;
  reg     [                39:0] bytes_c;
  reg     [                 7:0] short_c;
  reg     [                15:0] k_c;
  reg     [               111:0] len_c;
  reg     [                 7:0] ev_err_c;
  reg     [                 7:0] ev_over_c;
  reg     [                 7:0] ev_drop_c;
  reg     [                 7:0] ev_abort_c;
  reg     [              1023:0] data_c;
  reg     [              1023:0] crc_c;
  integer                        s;
  integer                        b;

  // Walk the segments in order. Segment counts are the frame base plus a
  // constant offset, so no increment chain runs across the beat.
  reg     [BD_MTX_SEG_CNT_W-1:0] base;
  reg     [BD_MTX_SEG_CNT_W-1:0] k;
  reg     [                 3:0] first;
  always @(*) begin
    cnt_n      = f_cnt;
    base       = f_cnt;
    first      = 4'd0;
    k          = f_cnt;
    in_n       = f_in;
    drop_n     = f_drop & ~(abort_due & (abort_ahead == 2'd0));
    err_n      = f_err;
    use_c      = 8'd0;
    sop_c      = 8'd0;
    end_c      = 8'd0;
    kind_c     = 16'd0;
    bytes_c    = 40'd0;
    short_c    = 8'd0;
    k_c        = 16'd0;
    len_c      = 112'd0;
    ev_err_c   = 8'd0;
    ev_over_c  = 8'd0;
    ev_drop_c  = 8'd0;
    ev_abort_c = 8'd0;
    starting   = 1'b0;
    seg_bytes  = 5'd16;
    total      = {BD_MTX_LEN_W{1'b0}};
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      seg_bytes = sel_eop[s] ? (5'd16 - {1'b0, sel_empty[4*s+:4]}) : 5'd16;
      if (sel_valid) begin
        if (drop_n) begin
          if (sel_eop[s]) drop_n = 1'b0;
        end else if (in_n | sel_sop[s]) begin
          starting = ~in_n;
          if (starting & ~link_ok) begin
            // Discard a frame that starts while the link is down
            ev_drop_c[s] = 1'b1;
            drop_n = ~sel_eop[s];
          end else begin
            if (starting) begin
              base     = {BD_MTX_SEG_CNT_W{1'b0}};
              first    = s[3:0];
              err_n    = 1'b0;
              in_n     = 1'b1;
              sop_c[s] = 1'b1;
            end
            use_c[s] = 1'b1;
            err_n = err_n | sel_err[s];
            k = base + {{(BD_MTX_SEG_CNT_W - 4) {1'b0}}, s[3:0] - first};
            total = {k, 4'd0} + {{(BD_MTX_LEN_W - 5) {1'b0}}, seg_bytes};
            k_c[2*s+:2] = k[1:0];
            short_c[s] = (k < BD_MTX_SHORT_SEGS) || ((k == BD_MTX_SHORT_SEGS) &&
                                                     (seg_bytes < BD_MTX_SHORT_BYTES));
            len_c[BD_MTX_LEN_W*s+:BD_MTX_LEN_W] = total;
            bytes_c[5*s+:5] = seg_bytes;
            if (~starting & ~link_ok) begin
              end_c[s] = 1'b1;
              kind_c[2*s+:2] = BD_MTX_END_ERROR;
              ev_drop_c[s] = 1'b1;
              in_n = 1'b0;
              drop_n = ~sel_eop[s];
            end else if ((k > BD_MTX_MAX_SEGS) || ((k == BD_MTX_MAX_SEGS) &&
                                                   (seg_bytes > BD_MTX_MAX_BYTES))) begin
              end_c[s] = 1'b1;
              kind_c[2*s+:2] = BD_MTX_END_ERROR;
              ev_over_c[s] = 1'b1;
              in_n = 1'b0;
              drop_n = ~sel_eop[s];
            end else if (sel_eop[s]) begin
              end_c[s] = 1'b1;
              kind_c[2*s+:2] = err_n ? BD_MTX_END_ERROR : BD_MTX_END_TERM;
              ev_err_c[s] = err_n;
              in_n = 1'b0;
            end
          end
        end
      end
    end
    // Carry the count of an open frame
    if (sel_valid) cnt_n = base + {{(BD_MTX_SEG_CNT_W - 4) {1'b0}}, 4'd8 - first};

    // End the open frame in segment 0 with no data bytes
    if (abort_go) begin
      use_c[0] = 1'b1;
      end_c[0] = 1'b1;
      kind_c[1:0] = BD_MTX_END_ABORT;
      bytes_c[4:0] = 5'd0;
      k_c[1:0] = f_cnt[1:0];
      len_c[BD_MTX_LEN_W-1:0] = {f_cnt, 4'd0};
      ev_abort_c[0] = 1'b1;
      in_n = 1'b0;
      drop_n = 1'b0;
    end
  end

  // Clear bytes past the end and invert the first four for the CRC. The
  // inversion stands for the all-ones initial value, so every segment CRC
  // can start from zero and trailing zero fill can be removed afterwards.
  always @(*) begin
    data_c = abort_go ? {BD_MTX_DATA_W{1'b0}} : sel_data;
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      for (b = 0; b < BD_MTX_SEG_BYTES; b = b + 1) begin
        if (end_c[s] && (b >= bytes_c[5*s+:5])) data_c[8*(BD_MTX_SEG_BYTES*s+b)+:8] = 8'd0;
      end
    end
    crc_c = data_c;
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      if (sop_c[s]) crc_c[BD_MTX_SEG_W*s+:32] = ~data_c[BD_MTX_SEG_W*s+:32];
    end
    bd_mtx_in_take    = sel_valid | abort_go;
    bd_mtx_in_crc_data = crc_c;
    bd_mtx_in_crc_sop = sop_c;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_cnt                 <= {BD_MTX_SEG_CNT_W{1'b0}};
      f_in                  <= 1'b0;
      f_drop                <= 1'b0;
      f_err                 <= 1'b0;
      f_abort               <= 1'b0;
      abort_wait            <= 2'd0;
      bd_mtx_in_valid_s1    <= 1'b0;
      bd_mtx_in_use_s1      <= 8'd0;
      bd_mtx_in_sop_s1      <= 8'd0;
      bd_mtx_in_end_s1      <= 8'd0;
      bd_mtx_in_kind_s1     <= 16'd0;
      bd_mtx_in_bytes_s1    <= 40'd0;
      bd_mtx_in_short_s1    <= 8'd0;
      bd_mtx_in_k_s1        <= 16'd0;
      bd_mtx_in_len_s1      <= 112'd0;
      bd_mtx_in_class_s1    <= 24'd0;
      bd_mtx_in_seq_s1      <= 96'd0;
      bd_mtx_in_replay_s1   <= 16'd0;
      bd_mtx_in_ts_s1       <= 8'd0;
      bd_mtx_in_tag_s1      <= 128'd0;
      bd_mtx_in_ev_err_s1   <= 8'd0;
      bd_mtx_in_ev_over_s1  <= 8'd0;
      bd_mtx_in_ev_drop_s1  <= 8'd0;
      bd_mtx_in_ev_abort_s1 <= 8'd0;
    end else begin
      f_cnt                 <= cnt_n;
      f_in                  <= in_n;
      f_drop                <= drop_n;
      f_err                 <= err_n;
      f_abort               <= abort_due & ~abort_go & ~((abort_ahead == 2'd0) & ~f_in);
      abort_wait            <= abort_ahead - {1'b0, pop & (abort_ahead != 2'd0)};
      bd_mtx_in_valid_s1    <= sel_valid | abort_go;
      bd_mtx_in_use_s1      <= use_c;
      bd_mtx_in_sop_s1      <= sop_c;
      bd_mtx_in_end_s1      <= end_c;
      bd_mtx_in_kind_s1     <= kind_c;
      bd_mtx_in_bytes_s1    <= bytes_c;
      bd_mtx_in_short_s1    <= short_c;
      bd_mtx_in_k_s1        <= k_c;
      bd_mtx_in_len_s1      <= len_c;
      bd_mtx_in_class_s1    <= sel_class;
      bd_mtx_in_seq_s1      <= sel_seq;
      bd_mtx_in_replay_s1   <= sel_replay;
      bd_mtx_in_ts_s1       <= sel_ts & sop_c;
      bd_mtx_in_tag_s1      <= sel_tag;
      bd_mtx_in_ev_err_s1   <= ev_err_c;
      bd_mtx_in_ev_over_s1  <= ev_over_c;
      bd_mtx_in_ev_drop_s1  <= ev_drop_c;
      bd_mtx_in_ev_abort_s1 <= ev_abort_c;
    end
  end

  // Beat data needs no reset
  always @(posedge clk) begin
    bd_mtx_in_data_s1 <= data_c;
  end

endmodule
