// Free replay count table for equivalence proofs

module bd_llr_cnt (
    clk,
    clear_en,
    clear_index,
    set_en,
    set_index,
    set_value,
    read_index,
    read_value
);

  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire [1:0] clear_en;
  input wire [2*BD_LLR_CNT_AW-1:0] clear_index;
  input wire [1:0] set_en;
  input wire [2*BD_LLR_CNT_AW-1:0] set_index;
  input wire [2*BD_REPLAY_W-1:0] set_value;
  input wire [2*BD_LLR_CNT_AW-1:0] read_index;
  output wire [2*BD_REPLAY_W-1:0] read_value;

  // The table is read without a clock, so the read index is part of the request
  localparam integer ENTRY_W = BD_LLR_CNT_AW + BD_REPLAY_W;

  wire [2*BD_REPLAY_W-1:0] free_read_value;
  (* keep *) wire [4*ENTRY_W+2*BD_LLR_CNT_AW+3:0] free_request;
  wire [ENTRY_W-1:0] clear_0 = clear_en[0] ? {clear_index[0+:BD_LLR_CNT_AW], {BD_REPLAY_W{1'b0}}} : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] clear_1 = clear_en[1] ? {clear_index[BD_LLR_CNT_AW+:BD_LLR_CNT_AW], {BD_REPLAY_W{1'b0}}} : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] set_0 = set_en[0] ? {set_index[0+:BD_LLR_CNT_AW], set_value[0+:BD_REPLAY_W]} : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] set_1 = set_en[1] ? {set_index[BD_LLR_CNT_AW+:BD_LLR_CNT_AW], set_value[BD_REPLAY_W+:BD_REPLAY_W]} : {ENTRY_W{1'b0}};

  assign free_request = {clear_en, set_en, clear_0, clear_1, set_0, set_1, read_index};
  assign read_value = free_read_value;

endmodule
