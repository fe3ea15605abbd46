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
    bd_lane_rx_stamp_shift,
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
  input wire [BD_LANES * BD_LANE_STAMP_W-1:0] bd_lane_rx_stamp_shift;
  output wire bd_pcs_snoop_valid;
  output wire [BD_MSG_W-1:0] bd_pcs_snoop_msg;

  localparam integer SLOTS = BD_PCS_SNOOP_SLOTS;
  localparam integer SLOT_W = BD_PCS_SNOOP_SLOT_W;
  localparam integer HEAD = BD_PCS_SNOOP_HEAD;
  localparam integer CARRY_W = 10 * BD_PCS_SNOOP_CARRY;
  localparam integer WIN_W = BD_LINE_W + CARRY_W;
  localparam integer PICK_W = 10 * (BD_PCS_SNOOP_CARRY + 1);
  localparam integer MK_DATA_FIRST = 4;
  localparam integer MK_DATA_BLOCKS = 16;
  localparam integer REL_W = BD_PCS_SNOOP_REL_W;
  localparam integer STAMP_W = BD_LANE_STAMP_W;
  localparam [REL_W-1:0] REACH_RESET = 2;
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

  // Register the lane stamp shifts
  // They stay put while the lanes are aligned, and the register keeps the unit's input delay off
  // the slot paths.
  reg [BD_LANES*STAMP_W-1:0] lane_stamp;
  reg [REL_W-1:0] reach;
  reg [REL_W-1:0] reach_next;
  reg [REL_W-1:0] lane_reach;
  integer l;

  // Find the last raw line that can end a word of a lane cycle
  // A bit of lane cycle k lies in the aligned word of line k plus its lane's count, or of the line
  // after when that word took it from the older raw word of its pair, which bits 120 to 124 only do
  // below a shift of 5. Those bits can also finish their symbol in the raw line after their word.
  always @(*) begin
    reach_next = {REL_W{1'b0}};
    for (l = 0; l < BD_LANES; l = l + 1) begin
      lane_reach = {1'b0, lane_stamp[STAMP_W*l+7+:2]} + {{(REL_W - 1) {1'b0}}, 1'b1} +
          {{(REL_W - 1) {1'b0}}, lane_stamp[STAMP_W*l+:7] < 7'd5};
      if (lane_reach > reach_next) reach_next = lane_reach;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_stamp <= {BD_LANES{2'd1, 7'd125}};
      reach <= REACH_RESET;
    end else begin
      lane_stamp <= bd_lane_rx_stamp_shift;
      reach <= reach_next;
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
      pick = cut_window(window_ext, symbol);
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

  // Move the window by whole symbols, the largest step first
  // Each step shifts by a constant on one symbol bit, so no product of the
  // symbol is formed, and each step keeps only the bits that the smaller steps
  // can still reach.
  function automatic [PICK_W-1:0] cut_window;
    input [WIN_W+PICK_W-1:0] window;
    input [6:0] at;
    reg [WIN_W+PICK_W-1:0] moved;
    integer m;
    begin
      moved = window;
      for (m = 6; m >= 0; m = m - 1) begin
        if (at[m]) moved = moved >> (10 << m);
      end
      cut_window = moved[PICK_W-1:0];
    end
  endfunction

  // Count the lines each head waits for the rest of its lane cycle
  // A head's lane cycle is the line of its aligned word less the lane's count, and one less again
  // when its last bit came from the older raw word of the pair.
  reg [SLOTS*REL_W-1:0] rel;
  reg [2:0] end_lane;
  reg [6:0] end_bit;
  reg [STAMP_W-1:0] end_stamp;
  reg [7:0] end_sum;
  reg [REL_W-1:0] back;
  integer k;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      end_lane = slots_a[SLOT_W*k+26+:3];
      end_bit = slots_a[SLOT_W*k+19+:7];
      end_stamp = lane_stamp[STAMP_W*end_lane+:STAMP_W];
      end_sum = {1'b0, end_bit} + {1'b0, end_stamp[6:0]};
      back = {1'b0, end_stamp[8:7]} + {{(REL_W - 1) {1'b0}}, slots_a[SLOT_W*k+18]} +
          {{(REL_W - 1) {1'b0}}, end_sum < 8'd125};
      rel[REL_W*k+:REL_W] = reach - back;
    end
  end

  reg [SLOTS*HEAD-1:0] head_b;
  reg [SLOTS*58-1:0] state_b;
  reg [SLOTS*REL_W-1:0] rel_b;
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
    rel_b   <= rel;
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
  reg [SLOTS*REL_W-1:0] rel_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_c <= {SLOTS{1'b0}};
    end else begin
      pass_c <= pass;
    end
  end

  always @(posedge clk) begin
    found_c <= found;
    rel_c   <= rel_b;
  end

  // Pick the newest NACK of each lane cycle
  bd_pcs_snoop_pick u_pick (
      .clk               (clk),
      .rst_n             (rst_n),
      .pass_c            (pass_c),
      .found_c           (found_c),
      .rel_c             (rel_c),
      .bd_pcs_snoop_valid(bd_pcs_snoop_valid),
      .bd_pcs_snoop_msg  (bd_pcs_snoop_msg)
  );

endmodule
