// MAC transmit word placement

module bd_mtx_place #(
    parameter integer FIRST = 0,
    parameter integer COUNT = 12
) (
    clk,
    bd_mtx_group_data_s2,
    bd_mtx_group_first_s2,
    bd_mtx_group_start_s2,
    bd_mtx_group_mark_s2,
    bd_mtx_group_nd_s2,
    bd_mtx_group_end_s2,
    bd_mtx_group_type_s2,
    bd_mtx_group_off_s2,
    bd_mtx_group_total_s2,
    bd_mtx_place_word_s3
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEGS = BD_MTX_SEGS;
  localparam integer CHECK_W = BD_MTX_START_W - BD_MTX_START_USED_W;
  localparam [BD_MTX_CNT_W-1:0] ND_ONE = 1;
  localparam [BD_MTX_OFF_W-1:0] REST_ONE = 1;

  input wire clk;

  // segment descriptors and list offsets
  input wire [BD_MTX_DATA_W-1:0] bd_mtx_group_data_s2;
  input wire [SEGS-1:0] bd_mtx_group_first_s2;
  input wire [SEGS*BD_MTX_START_W-1:0] bd_mtx_group_start_s2;
  input wire [SEGS-1:0] bd_mtx_group_mark_s2;
  input wire [SEGS*BD_MTX_CNT_W-1:0] bd_mtx_group_nd_s2;
  input wire [SEGS-1:0] bd_mtx_group_end_s2;
  input wire [SEGS*BD_MTX_TYPE_W-1:0] bd_mtx_group_type_s2;
  input wire [SEGS*BD_MTX_OFF_W-1:0] bd_mtx_group_off_s2;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_group_total_s2;

  // list words of this group
  output reg [BD_MTX_IW*COUNT-1:0] bd_mtx_place_word_s3;

  // Segment ranges in the list: segment s holds p[BD_MTX_OFF_W-1:0]s off[s] up to the
  // next segment's offset, which is never below its own
  wire [BD_MTX_OFF_W-1:0] range_lo[0:SEGS-1];
  wire [BD_MTX_OFF_W-1:0] range_hi[0:SEGS-1];
  genvar g;
  generate
    for (g = 0; g < SEGS; g = g + 1) begin : g_range
      assign range_lo[g] = bd_mtx_group_off_s2[BD_MTX_OFF_W*g+:BD_MTX_OFF_W];
      if (g == SEGS - 1) begin : g_last
        assign range_hi[g] = bd_mtx_group_total_s2;
      end else begin : g_inner
        assign range_hi[g] = bd_mtx_group_off_s2[BD_MTX_OFF_W*(g+1)+:BD_MTX_OFF_W];
      end
    end
  endgenerate

  // Place every list position from the one segment whose range holds it
  reg [BD_MTX_IW*COUNT-1:0] list_c;
  reg [SEGS-1:0] hit;
  reg [BD_MTX_OFF_W-1:0] base;
  reg [BD_MTX_OFF_W-1:0] index;
  reg [BD_MTX_OFF_W-1:0] rest;
  reg [BD_MTX_SEG_W-1:0] data;
  reg [BD_MTX_START_W-1:0] start;
  reg [BD_MTX_CNT_W-1:0] nd;
  reg [BD_MTX_TYPE_W-1:0] end_type;
  reg first;
  reg mark;
  reg last;
  reg [BD_WORD_W-1:0] word;
  reg [BD_WORD_W-1:0] tail;
  integer p;
  integer s;
  always @(*) begin
    list_c = {(BD_MTX_IW * COUNT) {1'b0}};
    for (p = FIRST; p < FIRST + COUNT; p = p + 1) begin
      // Select the segment
      for (s = 0; s < SEGS; s = s + 1) begin
        hit[s] = (range_lo[s] <= p[BD_MTX_OFF_W-1:0]) && (range_hi[s] > p[BD_MTX_OFF_W-1:0]);
      end
      base     = {BD_MTX_OFF_W{1'b0}};
      data     = {BD_MTX_SEG_W{1'b0}};
      start    = {BD_MTX_START_W{1'b0}};
      nd       = {BD_MTX_CNT_W{1'b0}};
      end_type = {BD_MTX_TYPE_W{1'b0}};
      first    = 1'b0;
      mark     = 1'b0;
      last     = 1'b0;
      for (s = 0; s < SEGS; s = s + 1) begin
        base = base | (range_lo[s] & {BD_MTX_OFF_W{hit[s]}});
        data = data | (bd_mtx_group_data_s2[BD_MTX_SEG_W*s+:BD_MTX_SEG_W] & {BD_MTX_SEG_W{hit[s]}});
        start = start | (bd_mtx_group_start_s2[BD_MTX_START_W*s+:BD_MTX_START_W] &
                         {BD_MTX_START_W{hit[s]}});
        nd = nd | (bd_mtx_group_nd_s2[BD_MTX_CNT_W*s+:BD_MTX_CNT_W] & {BD_MTX_CNT_W{hit[s]}});
        end_type = end_type | (bd_mtx_group_type_s2[BD_MTX_TYPE_W*s+:BD_MTX_TYPE_W] &
                               {BD_MTX_TYPE_W{hit[s]}});
        first = first | (bd_mtx_group_first_s2[s] & hit[s]);
        mark = mark | (bd_mtx_group_mark_s2[s] & hit[s]);
        last = last | (bd_mtx_group_end_s2[s] & hit[s]);
      end

      // Decode the word at this index of the segment
      index = p[BD_MTX_OFF_W-1:0] - base;
      rest = index - {{(BD_MTX_OFF_W - 1) {1'b0}}, first};
      tail  = (nd == {BD_MTX_CNT_W{1'b0}}) ? data[BD_WORD_W-1:0] :
          ((nd == ND_ONE) ? data[BD_MTX_SEG_W-1:BD_WORD_W] : {BD_WORD_W{1'b0}});
      word = {BD_WORD_W{1'b0}};
      if (first && (index == {BD_MTX_OFF_W{1'b0}})) begin
        word = {
          {(BD_WORD_W - BD_MTX_START_BITS_W - CHECK_W) {1'b0}},
          start[BD_MTX_START_W-1-:CHECK_W],
          {BD_MTX_START_ZERO_W{1'b0}},
          start[BD_MTX_START_USED_W-1:0]
        };
        list_c[BD_MTX_IW*(p-FIRST)+:BD_MTX_IW] = {mark, BD_T_START, 1'b1, word};
      end else if (rest < {{(BD_MTX_OFF_W - BD_MTX_CNT_W) {1'b0}}, nd}) begin
        word = (rest == {BD_MTX_OFF_W{1'b0}}) ? data[BD_WORD_W-1:0] :
            ((rest == REST_ONE) ? data[BD_MTX_SEG_W-1:BD_WORD_W] : {BD_WORD_W{1'b0}});
        list_c[BD_MTX_IW*(p-FIRST)+:BD_MTX_IW] = {1'b0, {BD_MTX_TYPE_W{1'b0}}, 1'b0, word};
      end else if (last && (rest == {{(BD_MTX_OFF_W - BD_MTX_CNT_W) {1'b0}}, nd})) begin
        word = end_type[BD_MTX_TYPE_W-1] ? tail : {BD_WORD_W{1'b0}};
        list_c[BD_MTX_IW*(p-FIRST)+:BD_MTX_IW] = {1'b0, end_type, 1'b1, word};
      end else if (hit != {SEGS{1'b0}}) begin
        list_c[BD_MTX_IW*(p-FIRST)+:BD_MTX_IW] = {1'b0, BD_T_IDLE, 1'b1, word};
      end
    end
  end

  // List words need no reset
  always @(posedge clk) begin
    bd_mtx_place_word_s3 <= list_c;
  end

endmodule
