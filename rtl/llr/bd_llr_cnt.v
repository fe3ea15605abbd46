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

  wire [BD_LLR_CNT_AW-1:0] clear_index_0 = clear_index[0+:BD_LLR_CNT_AW];
  wire [BD_LLR_CNT_AW-1:0] clear_index_1 = clear_index[BD_LLR_CNT_AW+:BD_LLR_CNT_AW];
  wire [BD_LLR_CNT_AW-1:0] set_index_0 = set_index[0+:BD_LLR_CNT_AW];
  wire [BD_LLR_CNT_AW-1:0] set_index_1 = set_index[BD_LLR_CNT_AW+:BD_LLR_CNT_AW];
  wire [BD_REPLAY_W-1:0] set_value_0 = set_value[0+:BD_REPLAY_W];
  wire [BD_REPLAY_W-1:0] set_value_1 = set_value[BD_REPLAY_W+:BD_REPLAY_W];

  // The table has four write ports and two combinational read ports, which no
  // macro offers, so it is held in flops. A count is cleared when its frame is
  // numbered, before any read of it, and the later port wins on a collision.
  wire [BD_LLR_CNT_DEPTH*BD_REPLAY_W-1:0] count_flat;

  genvar entry;
  generate
    for (entry = 0; entry < BD_LLR_CNT_DEPTH; entry = entry + 1) begin : g_entry
      reg [BD_REPLAY_W-1:0] count;

      always @(posedge clk) begin
        if (set_en[1] && (set_index_1 == entry)) count <= set_value_1;
        else if (set_en[0] && (set_index_0 == entry)) count <= set_value_0;
        else if ((clear_en[1] && (clear_index_1 == entry)) ||
                 (clear_en[0] && (clear_index_0 == entry)))
          count <= {BD_REPLAY_W{1'b0}};
      end

      assign count_flat[BD_REPLAY_W*entry+:BD_REPLAY_W] = count;
    end
  endgenerate

  // Read both ports
  assign read_value = {
    count_flat[BD_REPLAY_W*read_index[BD_LLR_CNT_AW+:BD_LLR_CNT_AW]+:BD_REPLAY_W],
    count_flat[BD_REPLAY_W*read_index[0+:BD_LLR_CNT_AW]+:BD_REPLAY_W]
  };

endmodule
