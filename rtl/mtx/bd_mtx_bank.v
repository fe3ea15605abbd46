// MAC transmit word buffer bank

module bd_mtx_bank #(
    parameter integer WIDTH = 7
) (
    clk,
    rst_n,
    bd_mtx_merge_valid_s3,
    bd_mtx_merge_count_s3,
    bd_mtx_merge_fix_valid_s3,
    bd_mtx_merge_fix_word_s3,
    bd_mtx_bank_list,
    bd_mtx_bank_patch_lo,
    bd_mtx_bank_patch_hi,
    bd_pcs_slot_req,
    bd_mtx_fifo_req,
    bd_mtx_fifo_fill,
    bd_mtx_bank_front
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DEPTH = BD_MTX_FIFO_DEPTH;
  localparam integer AW = BD_MTX_FIFO_AW;
  localparam integer LIST = BD_MTX_LIST_MAX;
  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer INDEX_W = BD_MTX_OFF_W - 1;
  localparam integer FILL_PAD = AW + 1 - INDEX_W;
  localparam integer SLOT_DATA = WORDS - BD_BLOCKS_PER_BEAT;
  localparam [INDEX_W-1:0] NEED_FULL = WORDS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] NEED_SLOT = SLOT_DATA[INDEX_W-1:0];

  input wire clk;
  input wire rst_n;

  // word list, this bank's bits of every word
  input wire bd_mtx_merge_valid_s3;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_merge_count_s3;
  input wire [WIDTH*LIST-1:0] bd_mtx_bank_list;

  // FCS fix-ups: list word, and this bank's bits of the FCS in that word and
  // in the word after it
  input wire [BD_MTX_FIXES-1:0] bd_mtx_merge_fix_valid_s3;
  input wire [BD_MTX_FIXES*BD_MTX_OFF_W-1:0] bd_mtx_merge_fix_word_s3;
  input wire [BD_MTX_FIXES*WIDTH-1:0] bd_mtx_bank_patch_lo;
  input wire [BD_MTX_FIXES*WIDTH-1:0] bd_mtx_bank_patch_hi;

  // words the line takes
  input wire bd_pcs_slot_req;
  input wire bd_mtx_fifo_req;
  input wire [AW:0] bd_mtx_fifo_fill;

  // oldest words, this bank's bits
  output wire [WIDTH*WORDS-1:0] bd_mtx_bank_front;

  reg [WIDTH*DEPTH-1:0] store;
  reg [AW-1:0] wr_ptr;
  reg [AW-1:0] rd_ptr;

  // Patch the FCS bytes into the list. The CRC finishes beside the merge, so
  // its bytes arrive one stage after the words they belong to.
  reg [WIDTH*LIST-1:0] patched;
  reg [BD_MTX_OFF_W-1:0] at;
  integer f;
  integer p;
  always @(*) begin
    patched = bd_mtx_bank_list;
    for (f = 0; f < BD_MTX_FIXES; f = f + 1) begin
      at = bd_mtx_merge_fix_word_s3[BD_MTX_OFF_W*f+:BD_MTX_OFF_W];
      for (p = 0; p < LIST; p = p + 1) begin
        if (bd_mtx_merge_fix_valid_s3[f] && (at == p[BD_MTX_OFF_W-1:0]))
          patched[WIDTH*p+:WIDTH] = patched[WIDTH*p+:WIDTH] ^ bd_mtx_bank_patch_lo[WIDTH*f+:WIDTH];
        if (bd_mtx_merge_fix_valid_s3[f] && (at + 1'b1 == p[BD_MTX_OFF_W-1:0]))
          patched[WIDTH*p+:WIDTH] = patched[WIDTH*p+:WIDTH] ^ bd_mtx_bank_patch_hi[WIDTH*f+:WIDTH];
      end
    end
  end

  // Rotate the list and its write mask onto the write pointer, smallest
  // shift first so that each stage is only as wide as the words it can hold
  reg [DEPTH-1:0] list_mask;
  integer e;
  always @(*) begin
    list_mask = {DEPTH{1'b0}};
    for (e = 0; e < LIST; e = e + 1) begin
      list_mask[e] = bd_mtx_merge_valid_s3 && (e < bd_mtx_merge_count_s3);
    end
  end

  wire [WIDTH*DEPTH-1:0] rot_stage[0:AW];
  wire [DEPTH-1:0] mask_stage[0:AW];
  assign rot_stage[0]  = {{(WIDTH * (DEPTH - LIST)) {1'b0}}, patched};
  assign mask_stage[0] = list_mask;

  // Bring the oldest words to the front, largest shift first so that only the
  // words a beat can use survive the last stages
  wire [WIDTH*DEPTH-1:0] front_stage[0:AW];
  assign front_stage[AW] = store;

  genvar k;
  generate
    for (k = 0; k < AW; k = k + 1) begin : g_shift
      localparam integer N = 1 << k;
      assign rot_stage[k+1] = wr_ptr[k] ? {rot_stage[k][WIDTH*(DEPTH-N)-1:0], rot_stage[k][WIDTH*DEPTH-1-:WIDTH*N]}
                                        : rot_stage[k];
      assign mask_stage[k+1] = wr_ptr[k] ? {mask_stage[k][DEPTH-N-1:0], mask_stage[k][DEPTH-1-:N]}
                                         : mask_stage[k];
      assign front_stage[k] = rd_ptr[k] ? {front_stage[k+1][WIDTH*N-1:0], front_stage[k+1][WIDTH*DEPTH-1:WIDTH*N]}
                                        : front_stage[k+1];
    end
  endgenerate

  wire [WIDTH*DEPTH-1:0] rot = rot_stage[AW];
  wire [DEPTH-1:0] mask = mask_stage[AW];
  assign bd_mtx_bank_front = front_stage[0][WIDTH*WORDS-1:0];

  // Count the words the line takes, as the beat former does. Every bank keeps
  // its own pointers, so that no pointer bit has to cross to the banks after
  // the slot request arrives.
  wire [INDEX_W-1:0] need = bd_pcs_slot_req ? NEED_SLOT : NEED_FULL;
  wire [INDEX_W-1:0] taken = ({{FILL_PAD{1'b0}}, need} <= bd_mtx_fifo_fill) ? need :
      bd_mtx_fifo_fill[INDEX_W-1:0];
  wire [BD_MTX_OFF_W-1:0] popped = bd_mtx_fifo_req ? {1'b0, taken} : {BD_MTX_OFF_W{1'b0}};
  wire [BD_MTX_OFF_W-1:0] pushed = bd_mtx_merge_valid_s3 ? bd_mtx_merge_count_s3 : {BD_MTX_OFF_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {AW{1'b0}};
      rd_ptr <= {AW{1'b0}};
    end else begin
      wr_ptr <= wr_ptr + {1'b0, pushed};
      rd_ptr <= rd_ptr + {1'b0, popped};
    end
  end

  // Word storage needs no reset
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (mask[i]) store[WIDTH*i+:WIDTH] <= rot[WIDTH*i+:WIDTH];
    end
  end

endmodule
