// MAC transmit word buffer and beat former

module bd_mtx_fifo (
    clk,
    rst_n,
    bd_mtx_merge_valid_s3,
    bd_mtx_merge_word_s3,
    bd_mtx_merge_count_s3,
    bd_mtx_merge_fix_valid_s3,
    bd_mtx_merge_fix_word_s3,
    bd_mtx_fcs_wide_s3,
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
  localparam integer LIST = BD_MTX_LIST_MAX;
  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer PATCH_W = 2 * BD_WORD_W;

  // Every bank holds seven bits of each word, so that all banks are alike
  localparam integer BANK_W = 7;
  localparam integer BANKS = IW / BANK_W;

  input wire clk;
  input wire rst_n;

  // word list
  input wire bd_mtx_merge_valid_s3;
  input wire [IW*LIST-1:0] bd_mtx_merge_word_s3;
  input wire [BD_MTX_OFF_W-1:0] bd_mtx_merge_count_s3;
  input wire [BD_MTX_FIXES-1:0] bd_mtx_merge_fix_valid_s3;
  input wire [BD_MTX_FIXES*BD_MTX_OFF_W-1:0] bd_mtx_merge_fix_word_s3;
  input wire [BD_MTX_FIXES*PATCH_W-1:0] bd_mtx_fcs_wide_s3;

  // request pacing
  input wire bd_pcs_req;
  input wire bd_pcs_slot_req;

  // discard of the words held at a mode change
  input wire bd_llr_purge;

  // cumulative ACK of the retry receiver
  input wire [BD_SEQ_W-1:0] bd_llr_ack;
  input wire bd_llr_ack_valid;

  // fill for admission, and the request that takes words in this cycle
  output wire [AW:0] bd_mtx_fifo_fill;
  output wire bd_mtx_fifo_req;

  // beat out
  output wire bd_mtx_beat_valid;
  output wire [BD_WORDS_W-1:0] bd_mtx_beat;
  output wire [WORDS-1:0] bd_mtx_beat_ctrl;
  output wire [BD_BLOCKS_PER_BEAT-1:0] bd_mtx_beat_mark;

  // slot beat formed, owed back from later IDLE words
  output wire bd_mtx_slot_debt;
  output wire [BD_MTX_FILLER_W-1:0] bd_mtx_ev_filler;

  // Spread the FCS over word bits, zero above the data field
  wire [IW-1:0] patch_lo[0:BD_MTX_FIXES-1];
  wire [IW-1:0] patch_hi[0:BD_MTX_FIXES-1];

  genvar f;
  generate
    for (f = 0; f < BD_MTX_FIXES; f = f + 1) begin : g_patch
      assign patch_lo[f] = {{(IW - BD_WORD_W) {1'b0}}, bd_mtx_fcs_wide_s3[PATCH_W*f+:BD_WORD_W]};
      assign patch_hi[f] = {
        {(IW - BD_WORD_W) {1'b0}}, bd_mtx_fcs_wide_s3[PATCH_W*f+BD_WORD_W+:BD_WORD_W]
      };
    end
  endgenerate

  // Word banks
  wire [IW*WORDS-1:0] front;

  genvar b;
  genvar w;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [ BANK_W*LIST-1:0] list;
      wire [BANK_W*WORDS-1:0] bank_front;

      // Take this bank's bits of every list word
      for (w = 0; w < LIST; w = w + 1) begin : g_list
        assign list[BANK_W*w+:BANK_W] = bd_mtx_merge_word_s3[IW*w+BANK_W*b+:BANK_W];
      end

      bd_mtx_bank #(
          .WIDTH(BANK_W)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .bd_mtx_merge_valid_s3(bd_mtx_merge_valid_s3),
          .bd_mtx_merge_count_s3(bd_mtx_merge_count_s3),
          .bd_mtx_merge_fix_valid_s3(bd_mtx_merge_fix_valid_s3),
          .bd_mtx_merge_fix_word_s3(bd_mtx_merge_fix_word_s3),
          .bd_mtx_bank_list(list),
          .bd_mtx_bank_patch_lo({patch_lo[1][BANK_W*b+:BANK_W], patch_lo[0][BANK_W*b+:BANK_W]}),
          .bd_mtx_bank_patch_hi({patch_hi[1][BANK_W*b+:BANK_W], patch_hi[0][BANK_W*b+:BANK_W]}),
          .bd_pcs_slot_req(bd_pcs_slot_req),
          .bd_mtx_fifo_req(bd_mtx_fifo_req),
          .bd_mtx_fifo_fill(bd_mtx_fifo_fill),
          .bd_mtx_bank_front(bank_front)
      );

      // Put the bank's bits back into the oldest words
      for (w = 0; w < WORDS; w = w + 1) begin : g_front
        assign front[IW*w+BANK_W*b+:BANK_W] = bank_front[BANK_W*w+:BANK_W];
      end
    end
  endgenerate

  // Beat former
  bd_mtx_pick u_pick (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bd_mtx_merge_valid_s3(bd_mtx_merge_valid_s3),
      .bd_mtx_merge_count_s3(bd_mtx_merge_count_s3),
      .bd_mtx_fifo_front    (front),
      .bd_pcs_req           (bd_pcs_req),
      .bd_pcs_slot_req      (bd_pcs_slot_req),
      .bd_llr_purge         (bd_llr_purge),
      .bd_llr_ack           (bd_llr_ack),
      .bd_llr_ack_valid     (bd_llr_ack_valid),
      .bd_mtx_fifo_fill     (bd_mtx_fifo_fill),
      .bd_mtx_fifo_req      (bd_mtx_fifo_req),
      .bd_mtx_beat_valid    (bd_mtx_beat_valid),
      .bd_mtx_beat          (bd_mtx_beat),
      .bd_mtx_beat_ctrl     (bd_mtx_beat_ctrl),
      .bd_mtx_beat_mark     (bd_mtx_beat_mark),
      .bd_mtx_slot_debt     (bd_mtx_slot_debt),
      .bd_mtx_ev_filler     (bd_mtx_ev_filler)
  );

endmodule
