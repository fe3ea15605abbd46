// Replay counts by sequence number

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

  // Shared constants: each unit uses only some of them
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

  // A count is cleared when its frame is numbered, before any read of it
  reg [BD_REPLAY_W-1:0] count[0:BD_LLR_CNT_DEPTH-1];

  always @(posedge clk) begin
    if (clear_en[0]) count[clear_index[0+:BD_LLR_CNT_AW]] <= {BD_REPLAY_W{1'b0}};
    if (clear_en[1]) count[clear_index[BD_LLR_CNT_AW+:BD_LLR_CNT_AW]] <= {BD_REPLAY_W{1'b0}};
    if (set_en[0]) count[set_index[0+:BD_LLR_CNT_AW]] <= set_value[0+:BD_REPLAY_W];
    if (set_en[1])
      count[set_index[BD_LLR_CNT_AW+:BD_LLR_CNT_AW]] <= set_value[BD_REPLAY_W+:BD_REPLAY_W];
  end

  assign read_value = {
    count[read_index[BD_LLR_CNT_AW+:BD_LLR_CNT_AW]], count[read_index[0+:BD_LLR_CNT_AW]]
  };

endmodule
