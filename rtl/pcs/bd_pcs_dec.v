// Block decoder

module bd_pcs_dec (
    block,
    words,
    ctrl,
    invalid,
    bad,
    drop,
    fault_remote
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_pcs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BD_BLOCK_W-1:0] block;
  output reg [BD_PCS_BLOCK_DATA_W-1:0] words;
  output reg [BD_PCS_BLOCK_WORDS-1:0] ctrl;
  output reg invalid;
  output reg [BD_PCS_BLOCK_WORDS-1:0] bad;
  output reg [BD_PCS_DROP_W-1:0] drop;
  output reg [BD_PCS_BLOCK_WORDS-1:0] fault_remote;

  localparam integer WORDS = 4;
  localparam [63:0] ERROR_WORD = {60'd0, BD_T_ERROR};
  localparam [63:0] POISON_WORD = ERROR_WORD | (64'd1 << BD_ERROR_POISON_BIT);
  localparam [63:0] IDLE_WORD = {60'd0, BD_T_IDLE};
  localparam integer START_ZERO_W = BD_PCS_CHECK_LSB - BD_PCS_START_ZERO_LSB;

  integer k;
  integer n;
  reg seen;
  reg [63:0] word;
  reg [3:0] kind;
  reg [55:0] payload;
  reg valid;
  reg [3:0] term_len;

  always @(*) begin
    words = block[256:1];
    ctrl = 4'd0;
    invalid = 1'b0;
    bad = 4'd0;
    drop = 3'd0;
    fault_remote = 4'd0;
    seen = 1'b0;
    word = 64'd0;
    kind = BD_T_INVALID;
    payload = 56'd0;
    valid = 1'b0;
    term_len = 4'd0;
    k = 0;
    n = 0;

    // Reject a control block without control words
    if (!block[0] && block[4:1] == 4'd0) begin
      words   = {WORDS{ERROR_WORD}};
      ctrl    = 4'hF;
      invalid = 1'b1;
    end else if (!block[0]) begin
      ctrl = block[4:1];
      for (k = 0; k < WORDS; k = k + 1) begin

        // Unpack one word
        if (seen) begin
          word = block[1+64*k+:64];
        end else if (ctrl[k]) begin
          word = {block[9+64*k+:56], 4'h0, block[5+64*k+:4]};
          seen = 1'b1;
        end else if (k < WORDS - 1) begin
          // A data word ahead of every control word cannot be the last word
          word = block[5+64*k+:64];
        end

        // Validate control words by type
        if (ctrl[k]) begin
          kind = word[3:0];
          payload = word[63:8];
          valid = (word[7:4] == 4'h0);
          case (kind)
            BD_T_IDLE, BD_T_ERROR, BD_T_ABORT: valid = valid && (payload == 56'd0);
            BD_T_START:
            valid = valid && (word[BD_PCS_CHECK_LSB-1:BD_PCS_START_ZERO_LSB] == {START_ZERO_W{1'b0}})
                && (bd_pcs_check(word[55:8]) == word[63:56]);
            BD_T_MSG: ;
            BD_T_FAULT:
            valid = valid && (word[63:16] == 48'd0)
                && (word[15:8] == BD_FAULT_LOCAL || word[15:8] == BD_FAULT_REMOTE);
            BD_T_INVALID, BD_T_SLOT: valid = 1'b0;
            default: begin
              term_len = kind - BD_T_TERM0;
              for (n = 0; n < 7; n = n + 1) begin
                if (n >= {28'd0, term_len} && payload[8*n+:8] != 8'd0) valid = 1'b0;
              end
            end
          endcase

          // Replace bad words and drop failed messages
          if (!valid) begin
            word   = POISON_WORD;
            bad[k] = 1'b1;
          end else if (kind == BD_T_MSG && bd_pcs_check(word[55:8]) != word[63:56]) begin
            word = IDLE_WORD;
            drop = drop + 3'd1;
          end else if (kind == BD_T_FAULT && word[15:8] == BD_FAULT_REMOTE) begin
            fault_remote[k] = 1'b1;
          end
        end
        words[64*k+:64] = word;
      end
    end
  end

endmodule
