// Beat keystream

module bd_pcs_key (
    state,
    key,
    state_next
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_pcs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BD_SCR_W-1:0] state;
  output wire [BD_WORDS_W-1:0] key;
  output wire [BD_SCR_W-1:0] state_next;

  localparam [58*58-1:0] BEAT_ADVANCE = bd_scr_state_masks(1024);

  genvar q;
  genvar j;

  // Expand each block from the beat state
  generate
    for (q = 0; q < BD_BLOCKS_PER_BEAT; q = q + 1) begin : g_block
      localparam [256*58-1:0] MASKS = bd_scr_key_masks(q);
      for (j = 0; j < 256; j = j + 1) begin : g_bit
        assign key[256*q+j] = ^(MASKS[58*j+:58] & state);
      end
    end
  endgenerate

  // Step the state over four blocks
  assign state_next = bd_scr_apply(BEAT_ADVANCE, state);

endmodule
