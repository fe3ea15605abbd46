// fcor line correction and beat plan

module bd_fcor_asm #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fsyn_dly_sym,
    bd_fsyn_dly_valid,
    bd_fsyn_dly_cw_start,
    bd_fsyn_dly_cw_off,
    bd_fsyn_dly_cw_marker,
    bd_fsyn_raw_sym,
    bd_fsyn_raw_valid,
    bd_fsyn_raw_cw_start,
    bd_fsyn_raw_cw_off,
    bd_fsyn_raw_cw_marker,
    bd_fcor_st_err,
    bd_fcor_st_bad,
    bd_fcor_md_src_raw,
    bd_fcor_md_kill,
    bd_fcor_md_nostart,
    bd_fcor_md_hold,
    bd_fcor_md_switch,
    bd_lane_rx_stamp_shift,
    bd_fcor_as_window,
    bd_fcor_as_shift,
    bd_fcor_as_standin,
    bd_fcor_beat_valid,
    bd_fcor_beat_poison,
    bd_fcor_beat_first,
    bd_fcor_beat_reseed,
    bd_fcor_beat_byp,
    bd_fcor_beat_age,
    bd_fcor_bt_mk_fire,
    bd_fcor_bt_mk_bad
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LINE_W = SYMS * BD_SYM_W;
  localparam integer BACK = bd_fcor_back_lines(SYMS);
  localparam integer WIN_LINES = BACK + 1;
  localparam integer WIN_W = WIN_LINES * LINE_W;
  localparam integer SH_W = BD_FCOR_CUT_SHIFT_W;

  input wire clk;
  input wire rst_n;
  input wire [LINE_W-1:0] bd_fsyn_dly_sym;
  input wire bd_fsyn_dly_valid;
  input wire bd_fsyn_dly_cw_start;
  input wire [BD_FCOR_OFF_W-1:0] bd_fsyn_dly_cw_off;
  input wire bd_fsyn_dly_cw_marker;
  input wire [LINE_W-1:0] bd_fsyn_raw_sym;
  input wire bd_fsyn_raw_valid;
  input wire bd_fsyn_raw_cw_start;
  input wire [BD_FCOR_OFF_W-1:0] bd_fsyn_raw_cw_off;
  input wire bd_fsyn_raw_cw_marker;
  input wire [LINE_W-1:0] bd_fcor_st_err;
  input wire bd_fcor_st_bad;
  input wire bd_fcor_md_src_raw;
  input wire bd_fcor_md_kill;
  input wire bd_fcor_md_nostart;
  input wire bd_fcor_md_hold;
  input wire bd_fcor_md_switch;
  input wire [BD_LANES * BD_FCOR_STAMP_W-1:0] bd_lane_rx_stamp_shift;
  output wire [WIN_W-1:0] bd_fcor_as_window;
  output wire [SH_W-1:0] bd_fcor_as_shift;
  output wire bd_fcor_as_standin;
  output reg bd_fcor_beat_valid;
  output reg bd_fcor_beat_poison;
  output reg bd_fcor_beat_first;
  output reg bd_fcor_beat_reseed;
  output reg bd_fcor_beat_byp;
  output reg [BD_FCOR_AGE_W-1:0] bd_fcor_beat_age;
  output reg bd_fcor_bt_mk_fire;
  output reg bd_fcor_bt_mk_bad;

  localparam integer IDX_W = BD_FCOR_IDX_W;
  localparam integer SH_BASE = BD_SYM_W * (BACK * SYMS + BD_FCOR_BIAS);
  localparam integer AGE_W = 3;
  localparam integer POS_W = 7;
  localparam [IDX_W-1:0] LINE_SYMS = SYMS[IDX_W-1:0];
  localparam integer LAST_IDX_I = BD_CW_SYMS - 1 + BD_FCOR_BIAS;
  localparam [IDX_W-1:0] LAST_IDX = LAST_IDX_I[IDX_W-1:0];
  localparam integer HEADS = BD_BEATS_PER_CW * BD_BLOCKS_PER_BEAT * BACK;
  localparam [BD_BEATS_PER_CW*IDX_W-1:0] LAST_TAB = last_table(0);
  localparam [HEADS*IDX_W-1:0] HEAD_TAB = head_table(0);
  localparam [(1<<POS_W)*7-1:0] LANE_BIT_TAB = lane_bit_table(0);
  localparam integer LANE_W = 3;
  localparam integer STAMP_W = BD_FCOR_STAMP_W;
  localparam [BD_BEATS_PER_CW*BD_BLOCKS_PER_BEAT*LANE_W-1:0] HEAD_LANE_TAB = head_lane_table(0);

  // Index tables are built in 32-bit integers and only their low bits are kept
  /* verilator lint_off UNUSEDSIGNAL */

  // Biased index of the last symbol of each beat
  function automatic [BD_BEATS_PER_CW*IDX_W-1:0] last_table;
    input integer unused;
    integer b;
    integer v;
    begin
      last_table = {BD_BEATS_PER_CW * IDX_W{1'b0}};
      for (b = 0; b < BD_BEATS_PER_CW; b = b + 1) begin
        v = (BD_BEAT_W * b + BD_BEAT_W - 1) / BD_SYM_W + BD_FCOR_BIAS + unused;
        last_table[IDX_W*b+:IDX_W] = v[IDX_W-1:0];
      end
    end
  endfunction

  // Biased index of each block header, moved on by whole lines
  function automatic [HEADS*IDX_W-1:0] head_table;
    input integer unused;
    integer b;
    integer q;
    integer i;
    integer v;
    begin
      head_table = {HEADS * IDX_W{1'b0}};
      for (b = 0; b < BD_BEATS_PER_CW; b = b + 1) begin
        for (q = 0; q < BD_BLOCKS_PER_BEAT; q = q + 1) begin
          for (i = 0; i < BACK; i = i + 1) begin
            v = (BD_BEAT_W * b + BD_BLOCK_W * q) / BD_SYM_W + BD_FCOR_BIAS + i * SYMS + unused;
            head_table[IDX_W*((b*BD_BLOCKS_PER_BEAT+q)*BACK+i)+:IDX_W] = v[IDX_W-1:0];
          end
        end
      end
    end
  endfunction

  // Lane bit that carries the first bit of each line position
  // Positions 0 to 3 start at bit 120 of the lane word before their line, and lanes that carry
  // odd offsets of a line start their symbols five bits in.
  function automatic [(1<<POS_W)*7-1:0] lane_bit_table;
    input integer unused;
    integer p;
    integer v;
    begin
      lane_bit_table = {(1 << POS_W) * 7{1'b0}};
      for (p = 0; p < (1 << POS_W); p = p + 1) begin
        if (p < 4) v = 120;
        else v = 10 * ((p - 4) / 8) + (((p - 4) % 8) >= 4 ? 5 : 0) + unused;
        lane_bit_table[7*p+:7] = v[6:0];
      end
    end
  endfunction

  // Lane of each block header symbol
  function automatic [BD_BEATS_PER_CW*BD_BLOCKS_PER_BEAT*LANE_W-1:0] head_lane_table;
    input integer unused;
    integer b;
    integer q;
    integer v;
    begin
      head_lane_table = {BD_BEATS_PER_CW * BD_BLOCKS_PER_BEAT * LANE_W{1'b0}};
      for (b = 0; b < BD_BEATS_PER_CW; b = b + 1) begin
        for (q = 0; q < BD_BLOCKS_PER_BEAT; q = q + 1) begin
          v = ((BD_BEAT_W * b + BD_BLOCK_W * q) / BD_SYM_W) % BD_LANES + unused;
          head_lane_table[LANE_W*(b*BD_BLOCKS_PER_BEAT+q)+:LANE_W] = v[LANE_W-1:0];
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [                  LINE_W-1:0] sym;
  reg                                 valid;
  reg                                 start;
  reg  [                         6:0] off;
  reg                                 marker;
  reg  [                  LINE_W-1:0] err;
  reg                                 bad_new;

  // Codeword tracker
  reg                                 trk_act;
  reg                                 trk_bad;
  reg                                 trk_marker;
  reg                                 trk_byp;
  reg  [                   IDX_W-1:0] next_base;
  reg  [                    SH_W-1:0] next_shift;
  reg                                 standin_pend;
  wire                                use_line;
  wire                                old_act;
  wire                                take_start;
  wire                                pend_now;
  reg                                 fire;
  reg  [                         2:0] beat_idx;
  reg  [                    SH_W-1:0] shift_c;
  reg  [                        11:0] age_c;
  reg  [BD_BLOCKS_PER_BEAT*POS_W-1:0] pos_c;

  // First stage
  reg  [                  LINE_W-1:0] line_s1;
  reg  [    (WIN_LINES-1)*LINE_W-1:0] hist_s1;
  reg                                 fire_s1;
  reg                                 standin_s1;
  reg  [                         2:0] beat_s1;
  reg  [                    SH_W-1:0] shift_s1;
  reg  [                        11:0] age_s1;
  reg  [BD_BLOCKS_PER_BEAT*POS_W-1:0] pos_s1;
  reg  [                        11:0] age_late;
  reg                                 bad_s1;
  reg                                 marker_s1;
  reg                                 byp_s1;
  wire                                mk_beat;
  wire                                data_beat;

  // Choose the line source
  always @(*) begin
    if (bd_fcor_md_src_raw) begin
      sym     = bd_fsyn_raw_sym;
      valid   = bd_fsyn_raw_valid;
      start   = bd_fsyn_raw_cw_start;
      off     = bd_fsyn_raw_cw_off;
      marker  = bd_fsyn_raw_cw_marker;
      err     = {LINE_W{1'b0}};
      bad_new = 1'b0;
    end else begin
      sym     = bd_fsyn_dly_sym;
      valid   = bd_fsyn_dly_valid;
      start   = bd_fsyn_dly_cw_start;
      off     = bd_fsyn_dly_cw_off;
      marker  = bd_fsyn_dly_cw_marker;
      err     = bd_fcor_st_err;
      bad_new = bd_fcor_st_bad;
    end
  end

  assign use_line = valid && !bd_fcor_md_hold;
  assign old_act = trk_act && !bd_fcor_md_kill;
  assign take_start = use_line && start && !bd_fcor_md_nostart;
  assign pend_now = standin_pend || bd_fcor_md_switch;

  // Find the beat whose last symbol is in this line
  always @(*) begin : l_fire
    integer b;
    integer q;
    integer i;
    reg [AGE_W-1:0] back;
    back     = {AGE_W{1'b0}};
    fire     = 1'b0;
    beat_idx = 3'd0;
    shift_c  = {SH_W{1'b0}};
    age_c    = 12'd0;
    pos_c    = {BD_BLOCKS_PER_BEAT * POS_W{1'b0}};
    for (b = 0; b < BD_BEATS_PER_CW; b = b + 1) begin
      if (use_line && old_act && next_base <= LAST_TAB[IDX_W*b+:IDX_W] &&
          LAST_TAB[IDX_W*b+:IDX_W] <= next_base + LINE_SYMS - 1'b1) begin
        fire     = 1'b1;
        beat_idx = b[2:0];
        shift_c  = next_shift + BD_BEAT_W[SH_W-1:0] * b[SH_W-1:0];
        for (q = 0; q < BD_BLOCKS_PER_BEAT; q = q + 1) begin
          back = {AGE_W{1'b0}};
          for (i = 0; i < BACK; i = i + 1) begin
            if (HEAD_TAB[IDX_W*((b*BD_BLOCKS_PER_BEAT+q)*BACK+i)+:IDX_W] < next_base)
              back = back + 1'b1;
          end
          age_c[AGE_W*q+:AGE_W] = back;
          pos_c[POS_W*q+:POS_W] = HEAD_TAB[IDX_W*((b*BD_BLOCKS_PER_BEAT+q)*BACK)+:POS_W] +
              LINE_SYMS[POS_W-1:0] * {{(POS_W - AGE_W) {1'b0}}, back} - next_base[POS_W-1:0];
        end
      end
    end
  end

  // Advance the tracker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_act      <= 1'b0;
      trk_bad      <= 1'b0;
      trk_marker   <= 1'b0;
      trk_byp      <= 1'b0;
      next_base    <= {IDX_W{1'b0}};
      next_shift   <= {SH_W{1'b0}};
      standin_pend <= 1'b0;
    end else begin
      standin_pend <= pend_now && fire;
      if (use_line) begin
        if (take_start) begin
          trk_act <= 1'b1;
          trk_bad <= bad_new;
          trk_marker <= marker;
          trk_byp <= bd_fcor_md_src_raw;
          next_base <= BD_FCOR_BIAS[IDX_W-1:0] + LINE_SYMS - {4'd0, off};
          next_shift <= SH_BASE[SH_W-1:0] - BD_SYM_W[SH_W-1:0] * (BD_FCOR_BIAS[SH_W-1:0] + LINE_SYMS - {5'd0, off});
        end else begin
          trk_act    <= old_act && next_base + LINE_SYMS - 1'b1 < LAST_IDX;
          next_base  <= next_base + LINE_SYMS;
          next_shift <= next_shift - BD_SYM_W[SH_W-1:0] * LINE_SYMS;
        end
      end
    end
  end

  // Register the corrected line and the beat plan
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_s1    <= 1'b0;
      standin_s1 <= 1'b0;
      beat_s1    <= 3'd0;
      shift_s1   <= {SH_W{1'b0}};
      age_s1     <= 12'd0;
      pos_s1     <= {BD_BLOCKS_PER_BEAT * POS_W{1'b0}};
      bad_s1     <= 1'b0;
      marker_s1  <= 1'b0;
      byp_s1     <= 1'b0;
    end else begin
      fire_s1    <= fire;
      standin_s1 <= pend_now && !fire;
      beat_s1    <= beat_idx;
      shift_s1   <= shift_c;
      age_s1     <= age_c;
      pos_s1     <= pos_c;
      bad_s1     <= trk_bad;
      marker_s1  <= trk_marker;
      byp_s1     <= trk_byp;
    end
  end

  always @(posedge clk) begin
    if (use_line) begin
      line_s1 <= sym ^ err;
      hist_s1 <= {line_s1, hist_s1[(WIN_LINES-1)*LINE_W-1:LINE_W]};
    end
  end

  // Register the lane stamp shifts
  // They stay put while the lanes are aligned, and the register keeps the unit's input delay off
  // the age path.
  reg [BD_LANES*STAMP_W-1:0] lane_stamp;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_stamp <= {BD_LANES{2'd1, 7'd125}};
    else lane_stamp <= bd_lane_rx_stamp_shift;
  end

  // Age a header by the arrival of the first bit of its symbol
  // The lane unit gives each lane a bit shift and a count of cycles. The age counts from the cycle
  // after the line's newer word on the latest lane and adds the count of the header's lane, one
  // cycle more when the first bit at lane bit b has b plus the shift under 125, and one more for
  // positions 0 to 3, which start in the lane word before their line.
  always @(*) begin : l_late
    integer q;
    reg [POS_W-1:0] pos;
    reg [4:0] head;
    reg [LANE_W-1:0] lane;
    reg [STAMP_W-1:0] stamp;
    reg [7:0] sum;
    for (q = 0; q < BD_BLOCKS_PER_BEAT; q = q + 1) begin
      pos = pos_s1[POS_W*q+:POS_W];
      head = {2'd0, beat_s1} * BD_BLOCKS_PER_BEAT[4:0] + q[4:0];
      lane = HEAD_LANE_TAB[LANE_W*head+:LANE_W];
      stamp = lane_stamp[STAMP_W*lane+:STAMP_W];
      sum = {1'b0, LANE_BIT_TAB[7*pos+:7]} + {1'b0, stamp[6:0]};
      age_late[AGE_W*q+:AGE_W] = age_s1[AGE_W*q+:AGE_W] + {1'b0, stamp[8:7]} +
          {2'd0, sum < 8'd125} + {2'd0, pos < 7'd4};
    end
  end

  // Drop the marker beat, it feeds the marker verdict only
  // A switch into bypass sends one poisoned stand-in beat in the first slot without a beat, so
  // the frame cut by the dropped codewords ends poisoned. The switch back drops nothing.
  assign mk_beat = fire_s1 && marker_s1 && beat_s1 == 3'd0;
  assign data_beat = fire_s1 && !mk_beat;

  // Hand the window to the beat cut
  assign bd_fcor_as_window = {line_s1, hist_s1};
  assign bd_fcor_as_shift = shift_s1;
  assign bd_fcor_as_standin = standin_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fcor_beat_valid  <= 1'b0;
      bd_fcor_beat_poison <= 1'b0;
      bd_fcor_beat_first  <= 1'b0;
      bd_fcor_beat_reseed <= 1'b0;
      bd_fcor_beat_byp    <= 1'b0;
      bd_fcor_beat_age    <= 12'd0;
      bd_fcor_bt_mk_fire  <= 1'b0;
      bd_fcor_bt_mk_bad   <= 1'b0;
    end else begin
      bd_fcor_beat_valid  <= standin_s1 || data_beat;
      bd_fcor_beat_poison <= standin_s1 || (data_beat && bad_s1);
      bd_fcor_beat_first  <= data_beat && beat_s1 == (marker_s1 ? 3'd1 : 3'd0);
      bd_fcor_beat_reseed <= data_beat && marker_s1 && beat_s1 == 3'd1;
      bd_fcor_beat_byp    <= data_beat && byp_s1;
      bd_fcor_beat_age    <= data_beat ? age_late : 12'd0;
      bd_fcor_bt_mk_fire  <= mk_beat;
      bd_fcor_bt_mk_bad   <= bad_s1;
    end
  end

endmodule
