// Lane TX symbol error injection

module bd_lane_inject (
    clk,
    rst_n,
    bd_fenc_cw_start,
    bd_fenc_cw_off,
    cfg_inj_en,
    cfg_inj_count,
    cfg_inj_mode,
    cfg_inj_lane,
    cfg_inj_seed,
    cfg_inj_period,
    inj_s2,
    bd_lane_ev_inj_sym
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bd_fenc_cw_start;
  input wire [BD_LANE_CW_OFF_W-1:0] bd_fenc_cw_off;
  input wire cfg_inj_en;
  input wire [BD_LANE_INJ_COUNT_W-1:0] cfg_inj_count;
  input wire [BD_LANE_INJ_MODE_W-1:0] cfg_inj_mode;
  input wire [BD_LANE_ID_W-1:0] cfg_inj_lane;
  input wire [BD_LANE_INJ_SEED_W-1:0] cfg_inj_seed;
  input wire [BD_LANE_INJ_PERIOD_W-1:0] cfg_inj_period;
  output reg [BD_LINE_W-1:0] inj_s2;
  output reg [BD_LANE_INJ_EV_W-1:0] bd_lane_ev_inj_sym;

  localparam integer SYM_W = BD_LANE_CW_SYM_W;
  localparam integer LFSR_W = 2 * BD_LANE_INJ_SEED_W;
  localparam [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;
  localparam [SYM_W-1:0] CW_LAST = 10'd543;
  localparam [SYM_W-1:0] PARITY_FIRST = 10'd514;
  localparam integer PARAM_W = 1 + 5 + 4 + 1 + 9 + 5;
  localparam integer KEY_W = PARAM_W + 10 + 6 + 6;

  // Register codeword framing from fenc
  reg                        cw_start_s1;
  reg [BD_LANE_CW_OFF_W-1:0] cw_off_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_start_s1 <= 1'b0;
      cw_off_s1   <= 7'd0;
    end else begin
      cw_start_s1 <= bd_fenc_cw_start;
      cw_off_s1   <= bd_fenc_cw_off;
    end
  end

  // Step the random source, held at the seed while disabled
  reg [LFSR_W-1:0] lfsr;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr <= 32'hFFFF_0000;
    else if (!cfg_inj_en) lfsr <= {cfg_inj_seed, ~cfg_inj_seed};
    else lfsr <= {1'b0, lfsr[31:1]} ^ (lfsr[0] ? LFSR_TAPS : 32'd0);
  end

  // Track the symbol index of line position 0
  reg [SYM_W-1:0] line_pos;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_pos <= CW_LAST;
    else if (cw_start_s1) line_pos <= 10'd100 - {3'd0, cw_off_s1};
    else if (line_pos <= CW_LAST) line_pos <= line_pos + 10'd100;
  end

  // Pick the injected codewords
  reg  [BD_LANE_INJ_PERIOD_W-1:0] period_count;
  wire                            pick_new = cfg_inj_en && (period_count >= cfg_inj_period);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) period_count <= 16'd0;
    else if (!cfg_inj_en) period_count <= 16'd0;
    else if (cw_start_s1) period_count <= pick_new ? 16'd0 : period_count + 1'b1;
  end

  // Draw the parameters of a new codeword
  wire [4:0] rand_parity = lfsr[23:19];
  wire [4:0] parity_rot = (rand_parity >= 5'd30) ? (rand_parity - 5'd30) : rand_parity;
  wire [PARAM_W-1:0] param_new = {pick_new, lfsr[4:0], lfsr[8:5], lfsr[9], lfsr[18:10], parity_rot};
  reg [PARAM_W-1:0] param_cur;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) param_cur <= {PARAM_W{1'b0}};
    else if (cw_start_s1) param_cur <= param_new;
  end

  // Derive the window bounds of a parameter set
  function automatic [KEY_W-1:0] make_key;
    input [PARAM_W-1:0] param;
    input [BD_LANE_INJ_COUNT_W-1:0] count;
    reg enable;
    reg [4:0] xor_key;
    reg [3:0] seg_key;
    reg odd_pick;
    reg [8:0] burst_start;
    reg [4:0] rot;
    reg [9:0] burst_end;
    reg [5:0] rot_end;
    reg [5:0] wrap_end;
    begin
      {enable, xor_key, seg_key, odd_pick, burst_start, rot} = param;
      burst_end = {1'b0, burst_start} + {5'd0, count};
      rot_end = {1'b0, rot} + {1'b0, count};
      wrap_end = (rot_end >= 6'd30) ? (rot_end - 6'd30) : 6'd0;
      make_key = {
        enable, xor_key, seg_key, odd_pick, burst_start, burst_end, rot, rot_end, wrap_end
      };
    end
  endfunction

  // Decide whether codeword symbol s is hit
  // A parity symbol p is hit when (p - rot) mod 30 is below the count, which is
  // tested as a window of p from rot, wrapping past parity symbol 29.
  function automatic hit_symbol;
    input [BD_LANE_CW_SYM_W-1:0] s;
    input [KEY_W-1:0] key;
    input [BD_LANE_INJ_MODE_W-1:0] mode;
    input [BD_LANE_INJ_COUNT_W-1:0] count;
    input [BD_LANE_ID_W-1:0] lane;
    reg enable;
    reg [4:0] xor_key;
    reg [3:0] seg_key;
    reg odd_pick;
    reg [8:0] burst_start;
    reg [9:0] burst_end;
    reg [4:0] rot;
    reg [5:0] rot_end;
    reg [5:0] wrap_end;
    reg [5:0] seg;
    reg [6:0] lane_sym;
    reg [4:0] par_index;
    begin
      {enable, xor_key, seg_key, odd_pick, burst_start, burst_end, rot, rot_end, wrap_end} = key;
      seg = s[9:4];
      lane_sym = s[9:3];
      par_index = s[4:0] - PARITY_FIRST[4:0];
      hit_symbol = 1'b0;
      if (enable && (s <= CW_LAST)) begin
        case (mode)
          BD_INJ_RANDOM:
          hit_symbol = (s[3:0] == (seg_key ^ seg[3:0])) && ((seg ^ {1'b0, xor_key}) < {1'b0, count});
          BD_INJ_LANE:
          hit_symbol = (s[2:0] == lane) && (lane_sym[0] == odd_pick) &&
              ((lane_sym[6:1] ^ {1'b0, xor_key}) < {1'b0, count});
          BD_INJ_PARITY:
          hit_symbol = (s >= PARITY_FIRST) &&
              ((par_index >= rot) ? ({1'b0, par_index} < rot_end) : ({1'b0, par_index} < wrap_end));
          default: hit_symbol = (s >= {1'b0, burst_start}) && (s < burst_end);
        endcase
      end
    end
  endfunction

  // Pick each symbol's codeword, then test it once
  wire    [       KEY_W-1:0] key_new = make_key(param_new, cfg_inj_count);
  wire    [       KEY_W-1:0] key_cur = make_key(param_cur, cfg_inj_count);
  wire    [       SYM_W-1:0] base_new = 10'd0 - {3'd0, cw_off_s1};
  reg     [BD_LINE_SYMS-1:0] hit_s1;
  reg     [   BD_LINE_W-1:0] pattern_s1;
  reg     [  2*BD_SYM_W-1:0] value_dbl;
  reg                        take_new;
  reg     [       SYM_W-1:0] symbol;
  integer                    k;
  integer                    n;
  always @(*) begin
    value_dbl = {2{(lfsr[31:22] == 10'd0) ? 10'h001 : lfsr[31:22]}};
    for (k = 0; k < BD_LINE_SYMS; k = k + 1) begin
      take_new = cw_start_s1 && (k >= cw_off_s1);
      symbol = (take_new ? base_new : line_pos) + k[9:0];
      hit_s1[k] = hit_symbol(symbol, take_new ? key_new : key_cur, cfg_inj_mode, cfg_inj_count,
                             cfg_inj_lane);
      pattern_s1[10*k+:10] = hit_s1[k] ? value_dbl[(k%10)+:10] : 10'd0;
    end
  end

  // Count injected symbols, spreading a busy cycle over the next ones
  reg [BD_LINE_SYMS-1:0] hit_s2;
  reg [7:0] pending;
  reg [6:0] hit_count;
  always @(*) begin
    hit_count = 7'd0;
    for (n = 0; n < BD_LINE_SYMS; n = n + 1) hit_count = hit_count + {6'd0, hit_s2[n]};
  end
  wire [7:0] pending_sum = pending + {1'b0, hit_count};
  wire [4:0] ev_next = (pending_sum > 8'd31) ? 5'd31 : pending_sum[4:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s2 <= {BD_LINE_SYMS{1'b0}};
      pending <= 8'd0;
      bd_lane_ev_inj_sym <= 5'd0;
    end else begin
      hit_s2 <= hit_s1;
      pending <= pending_sum - {3'd0, ev_next};
      bd_lane_ev_inj_sym <= ev_next;
    end
  end

  always @(posedge clk) begin
    inj_s2 <= pattern_s1;
  end

endmodule
