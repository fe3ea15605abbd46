// Client bus statistics tap

module bd_csr_tap #(
    parameter integer LINE = 0
) (
    clk,
    rst_n,
    tap_valid,
    tap_sop,
    tap_eop,
    tap_err,
    tap_empty,
    tap_status,
    bd_csr_tap_frame,
    bd_csr_tap_bytes,
    bd_csr_tap_retry
);

  // Shared tables carry more constants than the tap uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEGS = 8;
  localparam integer EMPTY_W = 4;
  localparam integer ENDS_W = 2;
  localparam integer STATUS_W = 3;
  localparam integer NSEG_W = 4;
  localparam integer LEN_W = 14;
  localparam integer SUM_W = LEN_W + 1;
  localparam integer ENDS = 2;
  localparam integer COUNTS = BD_STAT_DROP_LINK_DOWN;
  localparam integer CNT_W = BD_EV_CNT_W;
  localparam integer BYTES_W = BD_EV_BYTES_W;
  localparam [LEN_W-1:0] LEN_SAT = {LEN_W{1'b1}};
  localparam [LEN_W-1:0] FRAME_MIN = BD_FRAME_MIN[LEN_W-1:0];
  localparam [LEN_W-1:0] FRAME_MAX = BD_FRAME_MAX[LEN_W-1:0];
  localparam [LEN_W-1:0] CLIENT_MAX = BD_CLIENT_MAX[LEN_W-1:0];
  localparam [LEN_W-1:0] FCS_BYTES = 4;
  localparam [LEN_W-1:0] PADDED = FRAME_MIN - FCS_BYTES;
  localparam integer SEG_PAD = SUM_W - NSEG_W - EMPTY_W;

  // Size bin edges
  localparam [LEN_W-1:0] BIN_128 = 128;
  localparam [LEN_W-1:0] BIN_256 = 256;
  localparam [LEN_W-1:0] BIN_512 = 512;
  localparam [LEN_W-1:0] BIN_1024 = 1024;
  localparam [LEN_W-1:0] BIN_1519 = 1519;

  localparam [ENDS_W-1:0] ENDS_NONE = 0;
  localparam [ENDS_W-1:0] ENDS_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire tap_valid;
  input wire [SEGS-1:0] tap_sop;
  input wire [SEGS-1:0] tap_eop;
  input wire [SEGS-1:0] tap_err;
  input wire [SEGS*EMPTY_W-1:0] tap_empty;
  input wire [SEGS*STATUS_W-1:0] tap_status;
  output reg [COUNTS*CNT_W-1:0] bd_csr_tap_frame;
  output reg [BYTES_W-1:0] bd_csr_tap_bytes;
  output reg [CNT_W-1:0] bd_csr_tap_retry;

  // Register the bus
  reg                         valid_s1;
  reg     [         SEGS-1:0] sop_s1;
  reg     [         SEGS-1:0] eop_s1;
  reg     [ SEGS*EMPTY_W-1:0] empty_s1;
  reg     [SEGS*STATUS_W-1:0] status_s1;

  integer                     g;
  integer                     s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      sop_s1    <= {SEGS{1'b0}};
      eop_s1    <= {SEGS{1'b0}};
      empty_s1  <= {(SEGS * EMPTY_W) {1'b0}};
      status_s1 <= {(SEGS * STATUS_W) {1'b0}};
    end else begin
      valid_s1 <= tap_valid;
      sop_s1   <= tap_valid ? tap_sop : {SEGS{1'b0}};
      eop_s1   <= tap_valid ? tap_eop : {SEGS{1'b0}};
      empty_s1 <= tap_empty;
      for (g = 0; g < SEGS; g = g + 1) begin
        status_s1[STATUS_W*g+:STATUS_W] <= tap_err[g] ? BD_ST_ERROR :
            tap_status[STATUS_W*g+:STATUS_W];
      end
    end
  end

  // Mark the segments that hold frame bytes and split them at the ends. An end
  // outside a frame, such as the mark after a core reset, is not counted.
  reg                open_q;
  reg [   LEN_W-1:0] carry_q;
  reg                cur;
  reg [    SEGS-1:0] occ;
  reg [    SEGS-1:0] part_first;
  reg [    SEGS-1:0] part_second;
  reg [    SEGS-1:0] part_tail;
  reg [  ENDS_W-1:0] ends_seen;
  reg                first_end;
  reg                second_end;
  reg                first_fresh;
  reg [ EMPTY_W-1:0] first_empty;
  reg [ EMPTY_W-1:0] second_empty;
  reg [STATUS_W-1:0] first_status;
  reg [STATUS_W-1:0] second_status;
  reg                tail_fresh;

  always @(*) begin
    cur = open_q;
    occ = {SEGS{1'b0}};
    part_first = {SEGS{1'b0}};
    part_second = {SEGS{1'b0}};
    part_tail = {SEGS{1'b0}};
    ends_seen = ENDS_NONE;
    first_end = 1'b0;
    second_end = 1'b0;
    first_fresh = 1'b0;
    first_empty = {EMPTY_W{1'b0}};
    second_empty = {EMPTY_W{1'b0}};
    first_status = BD_ST_OK;
    second_status = BD_ST_OK;
    tail_fresh = 1'b0;
    for (s = 0; s < SEGS; s = s + 1) begin
      if (sop_s1[s]) begin
        cur = 1'b1;
        if (ends_seen == ENDS_NONE) first_fresh = 1'b1;
        tail_fresh = 1'b1;
      end
      occ[s] = cur;
      if (ends_seen == ENDS_NONE) part_first[s] = occ[s];
      else if (ends_seen == ENDS_ONE) part_second[s] = occ[s];
      if (eop_s1[s] && cur) begin
        if (ends_seen == ENDS_NONE) begin
          first_end = 1'b1;
          first_empty = empty_s1[EMPTY_W*s+:EMPTY_W];
          first_status = status_s1[STATUS_W*s+:STATUS_W];
        end else begin
          second_end = 1'b1;
          second_empty = empty_s1[EMPTY_W*s+:EMPTY_W];
          second_status = status_s1[STATUS_W*s+:STATUS_W];
        end
        ends_seen = ends_seen + 1'b1;
        part_tail = {SEGS{1'b0}};
        tail_fresh = 1'b0;
        cur = 1'b0;
      end else begin
        part_tail[s] = cur;
      end
    end
  end

  // Count whole segments
  function automatic [NSEG_W-1:0] count_segs;
    input [SEGS-1:0] segs;
    integer k;
    begin
      count_segs = {NSEG_W{1'b0}};
      for (k = 0; k < SEGS; k = k + 1) count_segs = count_segs + {{(NSEG_W - 1) {1'b0}}, segs[k]};
    end
  endfunction

  // Add with saturation, so that a runaway frame cannot wrap into a short one
  function automatic [LEN_W-1:0] sat_len;
    input [SUM_W-1:0] sum;
    begin
      sat_len = sum[LEN_W] ? LEN_SAT : sum[LEN_W-1:0];
    end
  endfunction

  // Register the split of the beat. The open flag is kept here and the carried
  // length one stage later, to keep the segment scan and the length adders in
  // separate cycles.
  reg                valid_s2;
  reg                open_s2;
  reg [    ENDS-1:0] end_s2;
  reg                first_fresh_s2;
  reg                tail_keep_s2;
  reg [  NSEG_W-1:0] first_segs_s2;
  reg [  NSEG_W-1:0] second_segs_s2;
  reg [  NSEG_W-1:0] tail_segs_s2;
  reg [ EMPTY_W-1:0] first_empty_s2;
  reg [ EMPTY_W-1:0] second_empty_s2;
  reg [STATUS_W-1:0] status_first_s2;
  reg [STATUS_W-1:0] status_second_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q           <= 1'b0;
      valid_s2         <= 1'b0;
      open_s2          <= 1'b0;
      end_s2           <= {ENDS{1'b0}};
      first_fresh_s2   <= 1'b0;
      tail_keep_s2     <= 1'b0;
      first_segs_s2    <= {NSEG_W{1'b0}};
      second_segs_s2   <= {NSEG_W{1'b0}};
      tail_segs_s2     <= {NSEG_W{1'b0}};
      first_empty_s2   <= {EMPTY_W{1'b0}};
      second_empty_s2  <= {EMPTY_W{1'b0}};
      status_first_s2  <= BD_ST_OK;
      status_second_s2 <= BD_ST_OK;
    end else begin
      if (valid_s1) open_q <= cur;
      valid_s2         <= valid_s1;
      open_s2          <= cur;
      end_s2           <= {second_end, first_end};
      first_fresh_s2   <= first_fresh;
      tail_keep_s2     <= !tail_fresh && (ends_seen == ENDS_NONE);
      first_segs_s2    <= count_segs(part_first);
      second_segs_s2   <= count_segs(part_second);
      tail_segs_s2     <= count_segs(part_tail);
      first_empty_s2   <= first_empty;
      second_empty_s2  <= second_empty;
      status_first_s2  <= first_status;
      status_second_s2 <= second_status;
    end
  end

  // Add up the lengths, carrying the open frame across beats
  wire [LEN_W-1:0] first_base = first_fresh_s2 ? {LEN_W{1'b0}} : carry_q;
  wire [LEN_W-1:0] tail_base = tail_keep_s2 ? carry_q : {LEN_W{1'b0}};
  wire [SUM_W-1:0] first_sum = {1'b0, first_base} + {{SEG_PAD{1'b0}}, first_segs_s2, {EMPTY_W{1'b0}}} -
      {{(SUM_W - EMPTY_W) {1'b0}}, first_empty_s2};
  wire [SUM_W-1:0] second_sum = {{SEG_PAD{1'b0}}, second_segs_s2, {EMPTY_W{1'b0}}} -
      {{(SUM_W - EMPTY_W) {1'b0}}, second_empty_s2};
  wire [SUM_W-1:0] tail_sum = {1'b0, tail_base} + {{SEG_PAD{1'b0}}, tail_segs_s2, {EMPTY_W{1'b0}}};

  reg [ENDS-1:0] end_s3;
  reg [LEN_W-1:0] len_first_s3;
  reg [LEN_W-1:0] len_second_s3;
  reg [STATUS_W-1:0] status_first_s3;
  reg [STATUS_W-1:0] status_second_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q          <= {LEN_W{1'b0}};
      end_s3           <= {ENDS{1'b0}};
      len_first_s3     <= {LEN_W{1'b0}};
      len_second_s3    <= {LEN_W{1'b0}};
      status_first_s3  <= BD_ST_OK;
      status_second_s3 <= BD_ST_OK;
    end else begin
      if (valid_s2) carry_q <= open_s2 ? sat_len(tail_sum) : {LEN_W{1'b0}};
      end_s3           <= end_s2;
      len_first_s3     <= sat_len(first_sum);
      len_second_s3    <= sat_len(second_sum);
      status_first_s3  <= status_first_s2;
      status_second_s3 <= status_second_s2;
    end
  end

  // Grade each end. On the TX side the length is the client length, so the
  // line length adds the pad and the FCS, and an oversize frame is cut.
  function automatic [LEN_W-1:0] line_len;
    input [LEN_W-1:0] len;
    begin
      if (LINE == 0) line_len = len;
      else if (len < PADDED) line_len = FRAME_MIN;
      else if (len > CLIENT_MAX) line_len = FRAME_MAX;
      else line_len = len + FCS_BYTES;
    end
  endfunction

  function automatic [STATUS_W-1:0] grade;
    input [LEN_W-1:0] len;
    input [STATUS_W-1:0] status;
    begin
      if ((LINE != 0) && (status == BD_ST_OK) && (len > CLIENT_MAX)) grade = BD_ST_LENGTH;
      else grade = status;
    end
  endfunction

  reg [    ENDS-1:0] end_s4;
  reg [   LEN_W-1:0] len_first_s4;
  reg [   LEN_W-1:0] len_second_s4;
  reg [STATUS_W-1:0] status_first_s4;
  reg [STATUS_W-1:0] status_second_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s4           <= {ENDS{1'b0}};
      len_first_s4     <= {LEN_W{1'b0}};
      len_second_s4    <= {LEN_W{1'b0}};
      status_first_s4  <= BD_ST_OK;
      status_second_s4 <= BD_ST_OK;
    end else begin
      end_s4           <= end_s3;
      len_first_s4     <= line_len(len_first_s3);
      len_second_s4    <= line_len(len_second_s3);
      status_first_s4  <= grade(len_first_s3, status_first_s3);
      status_second_s4 <= grade(len_second_s3, status_second_s3);
    end
  end

  // Sort each end into its counters. A frame outside 64 to 9,216 bytes and a
  // RETRY frame take no size bin.
  function automatic [COUNTS-1:0] classify;
    input [LEN_W-1:0] len;
    input [STATUS_W-1:0] status;
    reg [COUNTS-1:0] hit;
    begin
      hit = {COUNTS{1'b0}};
      case (status)
        BD_ST_OK:     hit[BD_STAT_FRAMES_OK] = 1'b1;
        BD_ST_FCS:    hit[BD_STAT_FCS_ERR] = 1'b1;
        BD_ST_LENGTH: hit[BD_STAT_LEN_ERR] = 1'b1;
        BD_ST_POISON: hit[BD_STAT_POISONED] = 1'b1;
        BD_ST_RETRY:  hit = {COUNTS{1'b0}};
        default:      hit[BD_STAT_CLIENT_ERR] = 1'b1;
      endcase
      if ((status != BD_ST_RETRY) && (len >= FRAME_MIN) && (len <= FRAME_MAX)) begin
        if (len == FRAME_MIN) hit[BD_STAT_BIN_64] = 1'b1;
        else if (len < BIN_128) hit[BD_STAT_BIN_65_127] = 1'b1;
        else if (len < BIN_256) hit[BD_STAT_BIN_128_255] = 1'b1;
        else if (len < BIN_512) hit[BD_STAT_BIN_256_511] = 1'b1;
        else if (len < BIN_1024) hit[BD_STAT_BIN_512_1023] = 1'b1;
        else if (len < BIN_1519) hit[BD_STAT_BIN_1024_1518] = 1'b1;
        else hit[BD_STAT_BIN_1519_MAX] = 1'b1;
      end
      classify = hit;
    end
  endfunction

  wire [COUNTS-1:0] hit_first = classify(len_first_s4, status_first_s4) & {COUNTS{end_s4[0]}};
  wire [COUNTS-1:0] hit_second = classify(len_second_s4, status_second_s4) & {COUNTS{end_s4[1]}};
  wire retry_first = end_s4[0] && (status_first_s4 == BD_ST_RETRY);
  wire retry_second = end_s4[1] && (status_second_s4 == BD_ST_RETRY);
  wire [LEN_W-1:0] ok_first = hit_first[BD_STAT_FRAMES_OK] ? len_first_s4 : {LEN_W{1'b0}};
  wire [LEN_W-1:0] ok_second = hit_second[BD_STAT_FRAMES_OK] ? len_second_s4 : {LEN_W{1'b0}};

  // Sum the two ends of each counter
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_csr_tap_frame <= {(COUNTS * CNT_W) {1'b0}};
      bd_csr_tap_bytes <= {BYTES_W{1'b0}};
      bd_csr_tap_retry <= {CNT_W{1'b0}};
    end else begin
      for (c = 0; c < COUNTS; c = c + 1) begin
        bd_csr_tap_frame[CNT_W*c+:CNT_W] <= {1'b0, hit_first[c]} + {1'b0, hit_second[c]};
      end
      bd_csr_tap_bytes <= {{(BYTES_W - LEN_W) {1'b0}}, ok_first} +
          {{(BYTES_W - LEN_W) {1'b0}}, ok_second};
      bd_csr_tap_retry <= {1'b0, retry_first} + {1'b0, retry_second};
    end
  end

endmodule
