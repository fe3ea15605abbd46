// Early NACK snoop

module bd_pcs_snoop (
    clk,
    rst_n,
    bd_fsyn_raw_sym,
    bd_fsyn_raw_valid,
    bd_fsyn_raw_cw_start,
    bd_fsyn_raw_cw_off,
    bd_lane_rx_cw_marker,
    bd_lane_rx_align,
    bd_pcs_snoop_valid,
    bd_pcs_snoop_msg
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_pcs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_LINE_W-1:0] bd_fsyn_raw_sym;
  input wire bd_fsyn_raw_valid;
  input wire bd_fsyn_raw_cw_start;
  input wire [BD_LANE_CW_OFF_W-1:0] bd_fsyn_raw_cw_off;
  input wire bd_lane_rx_cw_marker;
  input wire bd_lane_rx_align;
  output reg bd_pcs_snoop_valid;
  output reg [BD_MSG_W-1:0] bd_pcs_snoop_msg;

  localparam integer SLOTS = BD_PCS_SNOOP_SLOTS;
  localparam integer SLOT_W = BD_PCS_SNOOP_SLOT_W;
  localparam integer HEAD = BD_PCS_SNOOP_HEAD;
  localparam integer CARRY_W = 10 * BD_PCS_SNOOP_CARRY;
  localparam integer WIN_W = BD_LINE_W + CARRY_W;
  localparam integer PICK_W = 10 * (BD_PCS_SNOOP_CARRY + 1);
  localparam integer MK_DATA_FIRST = 4;
  localparam integer MK_DATA_BLOCKS = 16;
  localparam integer AGE_W = 7;
  localparam integer POS_W = BD_SYM_W;
  localparam integer OFF_W = 7;
  localparam [POS_W-1:0] CW_SYMS = BD_CW_SYMS[POS_W-1:0];
  localparam [POS_W-1:0] LINE_SYMS = BD_LINE_SYMS[POS_W-1:0];
  localparam [BD_PCS_SNOOP_PHASES*BD_PCS_SNOOP_ENTRY_W-1:0] TABLE = bd_pcs_snoop_table(0);
  localparam [58*58-1:0] BLOCK_ADVANCE = bd_scr_state_masks(256);
  localparam [256*58-1:0] KEY_MASKS = bd_scr_key_masks(0);

  // Scrambler states of the marker codeword data blocks
  function automatic [MK_DATA_BLOCKS*58-1:0] mk_states;
    input integer unused;
    integer m;
    begin
      for (m = 0; m < MK_DATA_BLOCKS; m = m + 1)
      mk_states[58*m+:58] = bd_scr_run(BD_SCR_SEED, 256 * m);
    end
  endfunction

  localparam [MK_DATA_BLOCKS*58-1:0] MK_STATES = mk_states(0);

  // Track the codeword phase of the line
  reg marker_cur;
  reg base_ok;
  reg [POS_W-1:0] base;
  wire [POS_W-1:0] off = {{(POS_W - OFF_W) {1'b0}}, bd_fsyn_raw_cw_off};
  // Codeword starts fall on multiples of four symbols, so bits 1:0 stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] base_now = !bd_fsyn_raw_cw_start ? base :
      (off == {POS_W{1'b0}}) ? {POS_W{1'b0}} : CW_SYMS - off;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_W-1:0] base_step = base + LINE_SYMS;
  wire [POS_W-3:0] phase = base_now[POS_W-1:2];
  wire line_ok = bd_fsyn_raw_valid && bd_lane_rx_align && (base_ok || bd_fsyn_raw_cw_start);

  // Look up each entry bit in its own column of the table. A column is a
  // small ROM that synthesis builds as logic, where the whole table would be
  // one ROM above the flow's memory limit.
  function automatic [255:0] table_column;
    input integer column;
    integer row;
    begin
      table_column = 256'd0;
      for (row = 0; row < BD_PCS_SNOOP_PHASES; row = row + 1)
      table_column[row] = TABLE[row*BD_PCS_SNOOP_ENTRY_W+column];
    end
  endfunction

  wire [BD_PCS_SNOOP_ENTRY_W-1:0] entry;
  genvar column;
  generate
    for (column = 0; column < BD_PCS_SNOOP_ENTRY_W; column = column + 1) begin : g_column
      localparam [255:0] COLUMN = table_column(column);
      assign entry[column] = COLUMN[phase];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_cur <= 1'b0;
      base_ok <= 1'b0;
      base <= {POS_W{1'b0}};
    end else begin
      if (!bd_lane_rx_align) base_ok <= 1'b0;
      else if (bd_fsyn_raw_valid && bd_fsyn_raw_cw_start) base_ok <= 1'b1;
      if (bd_fsyn_raw_valid) begin
        if (bd_fsyn_raw_cw_start) begin
          base <= LINE_SYMS - off;
          marker_cur <= bd_lane_rx_cw_marker;
        end else begin
          base <= (base_step >= CW_SYMS) ? base_step - CW_SYMS : base_step;
        end
      end
    end
  end

  // Register the line window and its slots
  reg [CARRY_W-1:0] carry;
  reg [WIN_W-1:0] window_a;
  reg [SLOTS*SLOT_W-1:0] slots_a;
  reg [SLOTS-1:0] marker_a;
  reg line_a;
  integer i;
  integer s;
  integer c;
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_a  <= {SLOTS * SLOT_W{1'b0}};
      marker_a <= {SLOTS{1'b0}};
      line_a   <= 1'b0;
    end else begin
      line_a  <= line_ok;
      slots_a <= entry;
      for (s = 0; s < SLOTS; s = s + 1) begin
        marker_a[s] <= entry[SLOT_W*s+16] ? bd_lane_rx_cw_marker : marker_cur;
      end
    end
  end

  always @(posedge clk) begin
    if (bd_fsyn_raw_valid) begin
      carry <= bd_fsyn_raw_sym[BD_LINE_W-1-:CARRY_W];
      window_a <= {bd_fsyn_raw_sym, carry};
    end
  end

  // Cut out the head of every completed block
  wire [WIN_W+PICK_W-1:0] window_ext = {{PICK_W{1'b0}}, window_a};
  reg [SLOTS*HEAD-1:0] head;
  reg [PICK_W-1:0] pick;
  reg [SLOTS*58-1:0] state;
  reg [SLOTS-1:0] slot_ok;
  reg [57:0] chain;
  reg chain_ok;
  reg [4:0] block;
  reg [3:0] mk_index;
  reg [6:0] symbol;
  reg [3:0] shift;
  reg slot_valid;
  reg [57:0] scr_next;
  reg scr_ok;

  always @(*) begin
    chain = scr_next;
    chain_ok = scr_ok;
    head = {SLOTS * HEAD{1'b0}};
    state = {SLOTS * 58{1'b0}};
    slot_ok = {SLOTS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_valid = slots_a[SLOT_W*i+17];
      block = slots_a[SLOT_W*i+11+:5];
      symbol = slots_a[SLOT_W*i+4+:7];
      shift = slots_a[SLOT_W*i+:4];
      mk_index = block[3:0] - MK_DATA_FIRST[3:0];
      pick = window_ext[symbol*10+:PICK_W];
      head[HEAD*i+:HEAD] = pick[{4'd0, shift}+:HEAD];

      // Skip the marker group and step the state per data block
      if (line_a && slot_valid && !(marker_a[i] && block < MK_DATA_FIRST[4:0])) begin
        if (marker_a[i]) begin
          chain = MK_STATES[58*mk_index+:58];
          chain_ok = 1'b1;
        end
        state[58*i+:58] = chain;
        slot_ok[i] = chain_ok;
        chain = bd_scr_apply(BLOCK_ADVANCE, chain);
      end
    end
  end

  reg [SLOTS*HEAD-1:0] head_b;
  reg [SLOTS*58-1:0] state_b;
  reg [SLOTS-1:0] ok_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_ok <= 1'b0;
      scr_next <= BD_SCR_SEED;
      ok_b <= {SLOTS{1'b0}};
    end else begin
      if (!bd_lane_rx_align) scr_ok <= 1'b0;
      else scr_ok <= chain_ok;
      scr_next <= chain;
      ok_b <= slot_ok;
    end
  end

  always @(posedge clk) begin
    head_b  <= head;
    state_b <= state;
  end

  // Descramble and check word 1
  reg [SLOTS-1:0] pass;
  reg [SLOTS*48-1:0] found;
  reg [2:0] plain_head;
  reg [63:0] plain_word;
  reg [47:0] data;
  reg [3:0] kind;
  reg type_ok;
  integer j;

  always @(*) begin
    pass  = {SLOTS{1'b0}};
    found = {SLOTS * 48{1'b0}};
    for (c = 0; c < SLOTS; c = c + 1) begin
      plain_head[0] = head_b[HEAD*c];
      for (j = 1; j < 3; j = j + 1) begin
        plain_head[j] = head_b[HEAD*c+j] ^ (^(KEY_MASKS[58*(j-1)+:58] & state_b[58*c+:58]));
      end
      for (j = 0; j < 64; j = j + 1) begin
        plain_word[j] = head_b[HEAD*c+65+j] ^ (^(KEY_MASKS[58*(64+j)+:58] & state_b[58*c+:58]));
      end

      // Accept a checked NACK in either word-1 layout
      if (plain_head[1]) type_ok = (plain_word[3:0] == BD_T_MSG) && (plain_word[7:4] == 4'h0);
      else type_ok = (plain_word[7:4] == BD_T_MSG);
      data = plain_word[55:8];
      kind = plain_word[11:8];
      found[48*c+:48] = data;
      pass[c] = ok_b[c] && !plain_head[0] && plain_head[2] && type_ok && (kind == BD_MSG_NACK)
          && (bd_pcs_check(data) == plain_word[63:56]);
    end
  end

  reg [SLOTS-1:0] pass_c;
  reg [SLOTS*48-1:0] found_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_c <= {SLOTS{1'b0}};
    end else begin
      pass_c <= pass;
    end
  end

  always @(posedge clk) begin
    found_c <= found;
  end

  // Pick the newest NACK that is not a repeat of the last one. A line can hold
  // the last copy of one NACK ahead of the first copy of the next, and the new
  // one must not wait for the next line.
  localparam integer EVENT_LSB = BD_MSG_EVENT_LSB - BD_PCS_MSG_LSB;
  localparam integer EVENT_W = BD_MSG_EVENT_W;
  localparam [EVENT_W-1:0] NEWER_MAX = {1'b0, {(EVENT_W - 1) {1'b1}}};

  // Loss-event numbers are newer when ahead by 1 to 127 mod 256
  function automatic newer;
    input [EVENT_W-1:0] a;
    input [EVENT_W-1:0] b;
    reg [EVENT_W-1:0] ahead;
    begin
      ahead = a - b;
      newer = (ahead != {EVENT_W{1'b0}}) && (ahead <= NEWER_MAX);
    end
  endfunction

  reg [47:0] pick_msg;
  reg pick_valid;
  reg [47:0] last_msg;
  reg last_valid;
  reg [AGE_W-1:0] last_age;
  reg [SLOTS-1:0] cand;
  reg [SLOTS*SLOTS-1:0] ahead_of;
  reg [1:0] win_low;
  reg [1:0] win_high;
  reg [1:0] win;
  integer o;

  always @(*) begin
    for (p = 0; p < SLOTS; p = p + 1) begin
      cand[p] = pass_c[p] && !(last_valid && found_c[48*p+:48] == last_msg);
    end

    // Compare every pair of slots
    for (p = 0; p < SLOTS; p = p + 1) begin
      for (o = 0; o < SLOTS; o = o + 1) begin
        ahead_of[SLOTS*p+o] =
            newer(found_c[48*p+EVENT_LSB+:EVENT_W], found_c[48*o+EVENT_LSB+:EVENT_W]);
      end
    end

    // Take the newest in two rounds, the earlier block on a tie
    win_low = (cand[1] && (!cand[0] || ahead_of[SLOTS*1+0])) ? 2'd1 : 2'd0;
    win_high = (cand[3] && (!cand[2] || ahead_of[SLOTS*3+2])) ? 2'd3 : 2'd2;
    win = (cand[win_high] && (!cand[win_low] || ahead_of[{win_high, win_low}])) ? win_high : win_low;
    pick_valid = cand != {SLOTS{1'b0}};
    pick_msg = found_c[48*win+:48];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_msg <= 48'd0;
      last_age <= {AGE_W{1'b0}};
      bd_pcs_snoop_valid <= 1'b0;
      bd_pcs_snoop_msg <= 48'd0;
    end else begin
      bd_pcs_snoop_valid <= pick_valid;
      if (pick_valid) bd_pcs_snoop_msg <= pick_msg;
      if (pick_valid) begin
        last_valid <= 1'b1;
        last_msg   <= pick_msg;
        last_age   <= {AGE_W{1'b0}};
      end else if (last_age == {AGE_W{1'b1}}) begin
        last_valid <= 1'b0;
      end else begin
        last_age <= last_age + 1'b1;
      end
    end
  end

endmodule
