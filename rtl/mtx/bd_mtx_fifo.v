// MAC transmit word buffer and beat former

module bd_mtx_fifo (
    input  wire          clk,
    input  wire          rst_n,
    // merged word list
    input  wire          bd_mtx_merge_valid_s3,
    input  wire [2519:0] bd_mtx_merge_word_s3,
    input  wire [   5:0] bd_mtx_merge_count_s3,
    input  wire [   1:0] bd_mtx_merge_fix_valid_s3,
    input  wire [  11:0] bd_mtx_merge_fix_word_s3,
    input  wire [   5:0] bd_mtx_merge_fix_byte_s3,
    input  wire [  63:0] bd_mtx_merge_fcs_s3,
    // request pacing
    input  wire          bd_pcs_req,
    input  wire          bd_pcs_slot_req,
    // fill for admission
    output wire [   7:0] bd_mtx_fifo_fill,
    // beat out
    output reg           bd_mtx_beat_valid,
    output reg  [1023:0] bd_mtx_beat,
    output reg  [  15:0] bd_mtx_beat_ctrl,
    output reg  [   3:0] bd_mtx_beat_mark,
    output reg  [   4:0] bd_mtx_ev_filler
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  reg [BD_MTX_IW-1:0] mem[0:BD_MTX_FIFO_DEPTH-1];
  reg [BD_MTX_FIFO_AW-1:0] wr_ptr;
  reg [BD_MTX_FIFO_AW-1:0] rd_ptr;
  reg [BD_MTX_FIFO_AW:0] fill;
  reg req_s1;

  assign bd_mtx_fifo_fill = {{(7 - BD_MTX_FIFO_AW) {1'b0}}, fill};

  // Patch the FCS bytes into the list. The CRC finishes beside the merge, so
  // its bytes arrive one stage after the words they belong to.
  reg [BD_MTX_IW*BD_MTX_LIST_MAX-1:0] patched;
  reg [127:0] fcs_wide;
  reg [5:0] at;
  integer f;
  always @(*) begin
    patched  = bd_mtx_merge_word_s3;
    fcs_wide = 128'd0;
    at       = 6'd0;
    for (f = 0; f < 2; f = f + 1) begin
      if (bd_mtx_merge_fix_valid_s3[f]) begin
        fcs_wide = {96'd0, bd_mtx_merge_fcs_s3[32*f+:32]} << (8 * bd_mtx_merge_fix_byte_s3[3*f+:3]);
        at = bd_mtx_merge_fix_word_s3[6*f+:6];
        if ({26'd0, at} < BD_MTX_LIST_MAX)
          patched[BD_MTX_IW*at+:64] = patched[BD_MTX_IW*at+:64] ^ fcs_wide[63:0];
        at = at + 6'd1;
        if ({26'd0, at} < BD_MTX_LIST_MAX)
          patched[BD_MTX_IW*at+:64] = patched[BD_MTX_IW*at+:64] ^ fcs_wide[127:64];
      end
    end
  end

  // Pick the words of the next beat
  reg     [BD_MTX_IW-1:0] pick;
  reg     [       1023:0] beat_c;
  reg     [         15:0] ctrl_c;
  reg     [          3:0] mark_c;
  reg     [          4:0] taken;
  reg     [          4:0] filler;
  reg     [          4:0] index;
  reg     [          4:0] need;
  integer                 q;

  // Word q takes buffer word q, less the slots ahead of it, so every
  // position has a fixed index and no count runs along the beat
  always @(*) begin
    beat_c = 1024'd0;
    ctrl_c = 16'd0;
    mark_c = 4'd0;
    filler = 5'd0;
    index  = 5'd0;
    pick   = {BD_MTX_IW{1'b0}};
    need   = bd_pcs_slot_req ? 5'd12 : 5'd16;
    taken  = ({3'd0, need} <= fill) ? need : fill[4:0];
    for (q = 0; q < BD_WORDS_PER_BEAT; q = q + 1) begin
      index = bd_pcs_slot_req ? (q[4:0] - ((q[4:0] + 5'd2) >> 2)) : q[4:0];
      if (bd_pcs_slot_req && (q % 4 == 1)) begin
        beat_c[64*q+:64] = {60'd0, BD_T_SLOT};
        ctrl_c[q] = 1'b1;
      end else if ({3'd0, index} < fill) begin
        pick = mem[rd_ptr+{2'd0, index}];
        if (pick[BD_MTX_IW_CTRL]) beat_c[64*q+:64] = {pick[55:0], 4'd0, pick[BD_MTX_IW_TYPE+:4]};
        else beat_c[64*q+:64] = pick[63:0];
        ctrl_c[q] = pick[BD_MTX_IW_CTRL];
        if (pick[BD_MTX_IW_TS]) mark_c[q/4] = 1'b1;
      end else begin
        // Fill an empty buffer with idle words, which the receiver drops
        beat_c[64*q+:64] = {60'd0, BD_T_IDLE};
        ctrl_c[q] = 1'b1;
        filler = filler + 5'd1;
      end
    end
  end

  wire [5:0] popped = req_s1 ? {1'b0, taken} : 6'd0;
  wire [5:0] pushed = bd_mtx_merge_valid_s3 ? bd_mtx_merge_count_s3 : 6'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr            <= {BD_MTX_FIFO_AW{1'b0}};
      rd_ptr            <= {BD_MTX_FIFO_AW{1'b0}};
      fill              <= {(BD_MTX_FIFO_AW + 1) {1'b0}};
      req_s1            <= 1'b0;
      bd_mtx_beat_valid <= 1'b0;
      bd_mtx_beat_ctrl  <= 16'd0;
      bd_mtx_beat_mark  <= 4'd0;
      bd_mtx_ev_filler  <= 5'd0;
    end else begin
      req_s1            <= bd_pcs_req;
      wr_ptr            <= wr_ptr + {1'b0, pushed};
      rd_ptr            <= rd_ptr + {1'b0, popped};
      fill              <= fill + {2'd0, pushed} - {2'd0, popped};
      bd_mtx_beat_valid <= req_s1;
      bd_mtx_beat_ctrl  <= req_s1 ? ctrl_c : 16'd0;
      bd_mtx_beat_mark  <= req_s1 ? mark_c : 4'd0;
      bd_mtx_ev_filler  <= req_s1 ? filler : 5'd0;
    end
  end

  // Word storage and beat data need no reset
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < BD_MTX_LIST_MAX; i = i + 1) begin
      if (bd_mtx_merge_valid_s3 && (i < bd_mtx_merge_count_s3))
        mem[wr_ptr+i[BD_MTX_FIFO_AW-1:0]] <= patched[BD_MTX_IW*i+:BD_MTX_IW];
    end
    if (req_s1) bd_mtx_beat <= beat_c;
  end

endmodule
