// Encoder line window

module bd_fenc_window #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fenc_beat_en,
    bd_fenc_beat_ok,
    bd_fenc_beat,
    bd_lane_tx_beat_marker,
    bd_lane_tx_beat_mark,
    bd_fenc_line_live,
    bd_fenc_line_pos,
    bd_fenc_beat_tail,
    bd_fenc_msg_s2,
    bd_fenc_pos_s2,
    bd_fenc_live_s2,
    bd_fenc_start_s2,
    bd_fenc_off_s2,
    bd_fenc_a_par_s2,
    bd_fenc_par_shift_s2,
    bd_fenc_marker_s2,
    bd_fenc_fire_s2
);

  // Shared includes hold constants for every unit, so unused ones are waived
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fenc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bd_fenc_beat_en;
  input wire bd_fenc_beat_ok;
  input wire [BD_BEAT_W-1:0] bd_fenc_beat;
  input wire bd_lane_tx_beat_marker;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_lane_tx_beat_mark;
  input wire bd_fenc_line_live;
  input wire [BD_FENC_POS_W-1:0] bd_fenc_line_pos;
  output wire [BD_FENC_TAIL_W-1:0] bd_fenc_beat_tail;
  output reg [SYMS*BD_SYM_W-1:0] bd_fenc_msg_s2;
  output reg [BD_FENC_POS_W-1:0] bd_fenc_pos_s2;
  output reg bd_fenc_live_s2;
  output reg bd_fenc_start_s2;
  output reg [BD_FENC_OFF_W-1:0] bd_fenc_off_s2;
  output reg [BD_FENC_CNT_W-1:0] bd_fenc_a_par_s2;
  output reg [BD_FENC_POS_W-1:0] bd_fenc_par_shift_s2;
  output reg bd_fenc_marker_s2;
  output reg [BD_FENC_FIRES_W-1:0] bd_fenc_fire_s2;

  localparam integer LINE_W = SYMS * BD_SYM_W;
  localparam integer CW_BITS = BD_MSG_SYMS * BD_SYM_W;
  localparam integer WIN_W = 2 * BD_BEAT_W;
  localparam integer POS_W = BD_FENC_POS_W;
  localparam integer END_W = BD_FENC_END_W;
  localparam integer CNT_W = BD_FENC_CNT_W;
  localparam integer OFF_W = BD_FENC_OFF_W;
  localparam integer BIT_W = BD_FENC_BIT_W;
  localparam integer INDEX_W = BD_FENC_INDEX_W;
  localparam integer MARK_W = BD_BLOCKS_PER_BEAT;
  localparam [POS_W-1:0] CW_SYMS = BD_CW_SYMS[POS_W-1:0];
  localparam [POS_W-1:0] MSG_SYMS = BD_MSG_SYMS[POS_W-1:0];
  localparam [END_W-1:0] LINE_SYMS = SYMS[END_W-1:0];

  // Hold the two newest beats
  reg [BD_BEAT_W-1:0] win_new_q;
  reg [BD_BEAT_W-1:0] win_prev_q;
  reg [   MARK_W-1:0] mark_new_q;
  reg [   MARK_W-1:0] mark_prev_q;
  reg                 marker_new_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_new_q   <= 4'd0;
      mark_prev_q  <= 4'd0;
      marker_new_q <= 1'b0;
    end else if (bd_fenc_beat_en) begin
      mark_new_q   <= bd_fenc_beat_ok ? bd_lane_tx_beat_mark : 4'd0;
      mark_prev_q  <= mark_new_q;
      marker_new_q <= bd_fenc_beat_ok && bd_lane_tx_beat_marker;
    end
  end

  always @(posedge clk) begin
    if (bd_fenc_beat_en) begin
      win_new_q  <= bd_fenc_beat;
      win_prev_q <= win_new_q;
    end
  end

  // Pass the tail of the newest beat to the parity engine
  assign bd_fenc_beat_tail = win_new_q[BD_BEAT_W-1-:BD_FENC_TAIL_W];

  // Describe each line from its position over four stages, two adders deep at most.
  // The window contents follow from the schedule, so the older beat index is derived too.
  // Symbol counts never exceed the line, so the upper bits of each difference are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] d0_pos = bd_fenc_line_pos;
  wire [END_W-1:0] d0_end = {1'b0, d0_pos} + LINE_SYMS;
  wire d0_wrap = d0_end > {1'b0, CW_SYMS};
  wire [POS_W-1:0] d0_off_full = CW_SYMS - d0_pos;
  wire [END_W-1:0] d0_a_end = d0_wrap ? {1'b0, CW_SYMS} : d0_end;
  wire [END_W-1:0] d0_a_msg_end = d0_a_end < {1'b0, MSG_SYMS} ? d0_a_end : {1'b0, MSG_SYMS};
  wire [END_W-1:0] d0_a_msg_full = d0_a_msg_end - {1'b0, d0_pos};
  wire [CNT_W-1:0] d0_a_msg = d0_pos < MSG_SYMS ? d0_a_msg_full[CNT_W-1:0] : 7'd0;
  wire [POS_W-1:0] d0_par_first = d0_pos > MSG_SYMS ? d0_pos : MSG_SYMS;
  wire [END_W-1:0] d0_a_par_full = d0_a_end - {1'b0, d0_par_first};
  wire [CNT_W-1:0] d0_a_par = d0_a_end > {1'b0, d0_par_first} ? d0_a_par_full[CNT_W-1:0] : 7'd0;
  wire [END_W-1:0] d0_b_msg_full = d0_end - {1'b0, CW_SYMS};
  wire [CNT_W-1:0] d0_b_msg = d0_wrap ? d0_b_msg_full[CNT_W-1:0] : 7'd0;
  wire [END_W-1:0] d0_last = d0_end - 11'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_W-1:0] d0_first_sym = d0_a_msg != 7'd0 ? d0_pos : 10'd0;
  wire [INDEX_W-1:0] d0_first_beat = d0_first_sym >= 10'd412 ? 3'd4 :
      d0_first_sym >= 10'd309 ? 3'd3 : d0_first_sym >= 10'd206 ? 3'd2 :
      d0_first_sym >= 10'd103 ? 3'd1 : 3'd0;

  // Name the newest beat started by the end of the line, then the one before it
  wire [INDEX_W-1:0] d0_new_beat = d0_wrap || d0_pos == 10'd0 ? 3'd0 :
      d0_last >= {1'b0, BD_FENC_BEAT4_SYM} ? 3'd4 : d0_last >= {1'b0, BD_FENC_BEAT3_SYM} ? 3'd3 :
      d0_last >= {1'b0, BD_FENC_BEAT2_SYM} ? 3'd2 : d0_last >= {1'b0, BD_FENC_BEAT1_SYM} ? 3'd1 : 3'd0;
  wire [INDEX_W-1:0] d0_prev_beat = d0_new_beat == 3'd0 ? 3'd4 : d0_new_beat - 3'd1;

  reg d1_live;
  reg d1_start;
  reg [OFF_W-1:0] d1_off;
  reg [CNT_W-1:0] d1_a_par;
  reg [CNT_W-1:0] d1_msg_syms;
  reg [POS_W-1:0] d1_pos;
  reg [POS_W-1:0] d1_first_sym;
  reg [INDEX_W-1:0] d1_prev_beat;
  reg d1_prev_older_cw;
  reg d2_live;
  reg d2_start;
  reg [OFF_W-1:0] d2_off;
  reg [CNT_W-1:0] d2_a_par;
  reg [POS_W-1:0] d2_pos;
  reg [BIT_W-1:0] d2_win_off;
  reg [BIT_W-1:0] d2_msg_bits;
  reg d3_live;
  reg d3_start;
  reg [OFF_W-1:0] d3_off;
  reg [CNT_W-1:0] d3_a_par;
  reg [POS_W-1:0] d3_pos;
  reg [BIT_W-1:0] d3_win_off;
  reg [BIT_W-1:0] d3_win_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_live <= 1'b0;
      d1_start <= 1'b0;
      d1_off <= 7'd0;
      d1_a_par <= 7'd0;
      d1_msg_syms <= 7'd0;
      d1_pos <= 10'd0;
      d1_first_sym <= 10'd0;
      d1_prev_beat <= 3'd0;
      d1_prev_older_cw <= 1'b0;
      d2_live <= 1'b0;
      d2_start <= 1'b0;
      d2_off <= 7'd0;
      d2_a_par <= 7'd0;
      d2_pos <= 10'd0;
      d2_win_off <= 13'd0;
      d2_msg_bits <= 13'd0;
      d3_live <= 1'b0;
      d3_start <= 1'b0;
      d3_off <= 7'd0;
      d3_a_par <= 7'd0;
      d3_pos <= 10'd0;
      d3_win_off <= 13'd0;
      d3_win_end <= 13'd0;
    end else begin
      d1_live <= bd_fenc_line_live;
      d1_start <= d0_wrap || d0_pos == 10'd0;
      d1_off <= d0_wrap ? d0_off_full[OFF_W-1:0] : 7'd0;
      d1_a_par <= d0_a_par;
      d1_msg_syms <= d0_a_msg + d0_b_msg;
      d1_pos <= d0_pos;
      d1_first_sym <= d0_first_sym;
      d1_prev_beat <= d0_prev_beat;
      d1_prev_older_cw <= d0_prev_beat > d0_first_beat;

      // Offset of the first message bit from the older window beat
      d2_live <= d1_live;
      d2_start <= d1_start;
      d2_off <= d1_off;
      d2_a_par <= d1_a_par;
      d2_pos <= d1_pos;
      d2_win_off <= {d1_first_sym, 3'd0} + {2'd0, d1_first_sym, 1'b0} -
          {d1_prev_beat, 5'd0, d1_prev_beat, 2'd0} +
          (d1_prev_older_cw ? CW_BITS[BIT_W-1:0] : {BIT_W{1'b0}});
      d2_msg_bits <= {3'd0, d1_msg_syms, 3'd0} + {5'd0, d1_msg_syms, 1'b0};

      d3_live <= d2_live;
      d3_start <= d2_start;
      d3_off <= d2_off;
      d3_a_par <= d2_a_par;
      d3_pos <= d2_pos;
      d3_win_off <= d2_win_off;
      d3_win_end <= d2_win_off + d2_msg_bits;
    end
  end

  // Shift the window to the first message bit of the line
  // The largest step goes first, so that each later stage carries only the bits that can
  // still reach the line. A plain shift operator keeps the whole window at every stage.
  // Only the line-wide slice of the shifted window is used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIN_W-1:0] win_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  integer step;
  always @* begin
    win_shift = {win_new_q, win_prev_q};
    for (step = BIT_W - 1; step >= 0; step = step - 1) begin
      if (d3_win_off[step]) win_shift = win_shift >> (1 << step);
    end
  end

  // Count marked blocks whose header bit falls in the line
  wire [2 * MARK_W-1:0] win_mark = {mark_new_q, mark_prev_q};
  reg [BD_FENC_FIRES_W-1:0] fire;
  integer blk;
  /* verilator lint_off UNUSEDSIGNAL */
  integer hdr_bit;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BIT_W-1:0] hdr;
  always @* begin
    fire = 3'd0;
    for (blk = 0; blk < 2 * BD_BLOCKS_PER_BEAT; blk = blk + 1) begin
      hdr_bit = BD_BLOCK_W * (blk % BD_BLOCKS_PER_BEAT) + BD_BEAT_W * (blk / BD_BLOCKS_PER_BEAT);
      hdr = hdr_bit[BIT_W-1:0];
      if (win_mark[blk] && hdr >= d3_win_off && hdr < d3_win_end) fire = fire + 3'd1;
    end
  end

  // Stage the line for parity insertion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fenc_pos_s2 <= 10'd0;
      bd_fenc_live_s2 <= 1'b0;
      bd_fenc_start_s2 <= 1'b0;
      bd_fenc_off_s2 <= 7'd0;
      bd_fenc_a_par_s2 <= 7'd0;
      bd_fenc_par_shift_s2 <= 10'd0;
      bd_fenc_marker_s2 <= 1'b0;
      bd_fenc_fire_s2 <= 3'd0;
    end else begin
      bd_fenc_pos_s2 <= d3_pos;
      bd_fenc_live_s2 <= d3_live;
      bd_fenc_start_s2 <= d3_live && d3_start;
      bd_fenc_off_s2 <= d3_off;
      bd_fenc_a_par_s2 <= d3_a_par;
      bd_fenc_par_shift_s2 <= CW_SYMS - d3_pos;
      bd_fenc_marker_s2 <= d3_live && d3_start && marker_new_q;
      bd_fenc_fire_s2 <= d3_live ? fire : 3'd0;
    end
  end

  always @(posedge clk) begin
    bd_fenc_msg_s2 <= win_shift[LINE_W-1:0];
  end

endmodule
