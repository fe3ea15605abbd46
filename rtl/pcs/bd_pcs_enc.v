// Block encoder

module bd_pcs_enc (
    words,
    ctrl,
    block
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_pcs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BD_PCS_BLOCK_DATA_W-1:0] words;
  input wire [BD_PCS_BLOCK_WORDS-1:0] ctrl;
  output reg [BD_BLOCK_W-1:0] block;

  localparam integer WORDS = 4;

  integer k;
  reg seen;

  // Pack data words and compress the first control word
  always @(*) begin
    block = {BD_BLOCK_W{1'b0}};
    seen  = 1'b0;
    k     = 0;
    if (ctrl == 4'd0) begin
      block = {words, 1'b1};
    end else begin
      block[4:1] = ctrl;
      for (k = 0; k < WORDS; k = k + 1) begin
        if (seen) begin
          block[1+64*k+:64] = words[64*k+:64];
        end else if (ctrl[k]) begin
          block[5+64*k+:4] = words[64*k+:4];
          block[9+64*k+:56] = words[64*k+8+:56];
          seen = 1'b1;
        end else if (k < WORDS - 1) begin
          // A data word ahead of every control word cannot be the last word
          block[5+64*k+:64] = words[64*k+:64];
        end
      end
    end
  end

endmodule
