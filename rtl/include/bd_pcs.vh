// PCS constants and helper functions

// Published latencies
localparam integer BD_PCS_RX_LAT = 2;
// The snoop counts from the raw line that closes the lane cycle of a NACK word
localparam integer BD_PCS_SNOOP_LAT = 4;

// Message queue and NACK repetition
localparam integer BD_PCS_MSGQ_DEPTH = 4;
localparam integer BD_PCS_MSGQ_PTR_W = 2;
localparam integer BD_PCS_MSGQ_CNT_W = 3;
localparam integer BD_PCS_NACK_SLOT_BEATS = 8;
localparam integer BD_PCS_NACK_CNT_W = 6;
localparam integer BD_PCS_NACK_PLACED_W = 3;
localparam integer BD_PCS_FAULT_HOLD = 8;

// Cycles of notice to the MAC before the slot request of a NACK
localparam integer BD_PCS_NACK_NOTICE = 12;
localparam integer BD_PCS_NOTICE_CNT_W = 4;

// A bypass verdict comes 2 to 4 cycles after the first beat of its codeword
// reaches the receiver. Word actions of bypass beats wait this many cycles
// after decode and take the verdict seen in the cycles between.
localparam integer BD_PCS_VERDICT_WAIT = 5;

// Queue entries placed in one beat, fewer in the beat of a NACK's first copy
localparam integer BD_PCS_PLACED_W = 2;
localparam [1:0] BD_PCS_PLACE_MAX = 2'd3;
localparam [1:0] BD_PCS_PLACE_NACK = 2'd2;

// Control word and block fields
localparam integer BD_PCS_TYPE_W = 4;
localparam integer BD_PCS_FAULT_CODE_LSB = 8;
localparam integer BD_PCS_FAULT_CODE_W = 8;
localparam integer BD_PCS_KIND_LSB = 0;
localparam integer BD_PCS_KIND_W = 4;
localparam integer BD_PCS_BLOCK_WORDS = 4;
localparam integer BD_PCS_BLOCK_DATA_W = 256;

// Message payload and check in the word, ACK in the payload
localparam integer BD_PCS_MSG_LSB = 8;
localparam integer BD_PCS_CHECK_LSB = 56;
localparam integer BD_PCS_CHECK_W = 8;
localparam integer BD_PCS_ACK_LSB = 4;

// START bits from here to the check are zero; the ACK fields sit below
localparam integer BD_PCS_START_ZERO_LSB = 38;

// Word of each block that carries a NACK copy
localparam integer BD_PCS_NACK_WORD = 1;

// Messages dropped in one block
localparam integer BD_PCS_DROP_W = 3;

// Snoop schedule table layout
localparam integer BD_PCS_SNOOP_SLOTS = 4;
localparam integer BD_PCS_SNOOP_PHASES = 136;
localparam integer BD_PCS_SNOOP_CARRY = 13;
localparam integer BD_PCS_SNOOP_HEAD = 129;
localparam integer BD_PCS_SNOOP_SLOT_W = 29;
localparam integer BD_PCS_SNOOP_ENTRY_W = 116;

// Raw lines after the first that can end words of one lane cycle
localparam integer BD_PCS_SNOOP_SPAN = 4;
localparam integer BD_PCS_SNOOP_REL_W = 3;

// Keystream masks of one 256-bit block
// Bit 58*j+i of the result is set when output o_(256*block+j) depends on
// state bit i of the block-0 state.  The sequence y_k holds y_k = S[57-k]
// for k < 58 and y_k = y_(k-58) ^ y_(k-19) after that, so o_n = y_(n+58).
function automatic [256*58-1:0] bd_scr_key_masks;
  input integer index;
  reg [58*58-1:0] window;
  reg [57:0] next;
  integer k;
  integer j;
  begin
    for (k = 0; k < 58; k = k + 1) window[58*k+:58] = 58'd1 << (57 - k);
    for (k = 0; k < 256; k = k + 1) bd_scr_key_masks[58*k+:58] = 58'd0;
    for (k = 0; k < 256 * index + 256; k = k + 1) begin
      next = window[0+:58] ^ window[58*39+:58];
      window = {next, window[58*58-1:58]};
      if (k >= 256 * index) begin
        j = k - 256 * index;
        bd_scr_key_masks[58*j+:58] = next;
      end
    end
  end
endfunction

// State masks after a number of steps
// Bit 58*i+m of the result is set when new state bit i depends on old bit m.
function automatic [58*58-1:0] bd_scr_state_masks;
  input integer steps;
  reg [58*58-1:0] window;
  reg [57:0] next;
  integer k;
  begin
    for (k = 0; k < 58; k = k + 1) window[58*k+:58] = 58'd1 << (57 - k);
    for (k = 0; k < steps; k = k + 1) begin
      next = window[0+:58] ^ window[58*39+:58];
      window = {next, window[58*58-1:58]};
    end
    for (k = 0; k < 58; k = k + 1) bd_scr_state_masks[58*k+:58] = window[58*(57-k)+:58];
  end
endfunction

// Run the scrambler on a known state
function automatic [57:0] bd_scr_run;
  input [57:0] start;
  input integer steps;
  reg [57:0] s;
  integer k;
  begin
    s = start;
    for (k = 0; k < steps; k = k + 1) s = {s[56:0], s[57] ^ s[18]};
    bd_scr_run = s;
  end
endfunction

// Apply a 58-bit linear map
function automatic [57:0] bd_scr_apply;
  input [58*58-1:0] masks;
  input [57:0] value;
  integer i;
  begin
    for (i = 0; i < 58; i = i + 1) bd_scr_apply[i] = ^(masks[58*i+:58] & value);
  end
endfunction

// Check field of word bits 8..55
function automatic [7:0] bd_pcs_check;
  input [47:0] data;
  reg [7:0] crc;
  reg fb;
  integer i;
  begin
    crc = 8'hFF;
    for (i = 0; i < 48; i = i + 1) begin
      fb = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
    end
    bd_pcs_check = crc;
  end
endfunction

// Build a message word from its payload
function automatic [63:0] bd_pcs_msg_word;
  input [47:0] data;
  begin
    bd_pcs_msg_word = {bd_pcs_check(data), data, 4'h0, 4'h5};
  end
endfunction

// Snoop schedule table
// One entry per codeword phase (line position 0 at codeword symbol 4*phase),
// four slots of {lane, lane word bit, prior word, valid, new codeword, block,
// window symbol, bit offset} for the blocks whose word-1 head (block bits
// 0..128) completes in that cycle. Lane and lane word bit locate the last head
// bit in the aligned lane word, which is the word before the line's own when
// the prior flag is set.
function automatic [BD_PCS_SNOOP_PHASES*BD_PCS_SNOOP_ENTRY_W-1:0] bd_pcs_snoop_table;
  input integer unused;
  integer phase;
  integer base;
  integer start;
  integer r;
  integer cw;
  integer first;
  integer last;
  integer pos;
  integer slot;
  integer bit_in_sym;
  reg [BD_PCS_SNOOP_SLOT_W-1:0] entry;
  // Only the low bits of each computed field are packed
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] field;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    for (phase = 0; phase < BD_PCS_SNOOP_PHASES; phase = phase + 1)
      bd_pcs_snoop_table[phase*BD_PCS_SNOOP_ENTRY_W+:BD_PCS_SNOOP_ENTRY_W] = {BD_PCS_SNOOP_ENTRY_W{1'b0}};
    for (phase = 0; phase < BD_PCS_SNOOP_PHASES; phase = phase + 1) begin
      base = 4 * phase;
      start = (base == 0) ? 0 : 544 - base;
      slot = 0;
      for (cw = 0; cw < 2; cw = cw + 1) begin
        for (r = 0; r < 20; r = r + 1) begin
          first = (257 * r) / 10;
          last = (257 * r + 128) / 10;
          if (cw == 0) pos = (base == 0) ? 1000 : last - base;
          else pos = (start <= 99) ? start + last : 1000;
          if (pos >= 0 && pos <= 99 && (cw == 1 || pos < start || base == 0)) begin
            entry[17] = 1'b1;
            entry[16] = (cw == 1);
            field = r;
            entry[15:11] = field[4:0];
            field = pos - (last - first) + BD_PCS_SNOOP_CARRY;
            entry[10:4] = field[6:0];
            field = (257 * r) % 10;
            entry[3:0] = field[3:0];

            // Place the last head bit in its lane word
            bit_in_sym = (257 * r + 128) % 10;
            field = last % 8;
            entry[28:26] = field[2:0];
            if (pos >= 4) begin
              field = 10 * ((pos - 4) / 8) + (((pos - 4) % 8) >= 4 ? 5 : 0) + bit_in_sym;
              entry[18] = 1'b0;
            end else if (bit_in_sym >= 5) begin
              field = bit_in_sym - 5;
              entry[18] = 1'b0;
            end else begin
              field = 120 + bit_in_sym;
              entry[18] = 1'b1;
            end
            entry[25:19] = field[6:0];
            if (slot < BD_PCS_SNOOP_SLOTS)
              bd_pcs_snoop_table[phase*BD_PCS_SNOOP_ENTRY_W+slot*BD_PCS_SNOOP_SLOT_W+:BD_PCS_SNOOP_SLOT_W] = entry;
            slot = slot + 1;
          end
        end
      end
    end
  end
endfunction
