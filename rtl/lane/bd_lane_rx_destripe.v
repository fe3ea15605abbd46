// Lane RX reorder, destripe and codeword framing

module bd_lane_rx_destripe (
    clk,
    rst_n,
    aligned_s2,
    inverse_map,
    aligned,
    frame_init,
    frame_age,
    cfg_rx_mk_period_log2,
    bd_lane_rx_sym,
    bd_lane_rx_valid,
    bd_lane_rx_cw_start,
    bd_lane_rx_cw_off,
    bd_lane_rx_cw_marker
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_LINE_W-1:0] aligned_s2;
  input wire [BD_LANES * BD_LANE_ID_W-1:0] inverse_map;
  input wire aligned;
  input wire frame_init;
  input wire frame_age;
  input wire [BD_LANE_PERIOD_LOG2_W-1:0] cfg_rx_mk_period_log2;
  output reg [BD_LINE_W-1:0] bd_lane_rx_sym;
  output reg bd_lane_rx_valid;
  output reg bd_lane_rx_cw_start;
  output reg [BD_LANE_CW_OFF_W-1:0] bd_lane_rx_cw_off;
  output reg bd_lane_rx_cw_marker;

  localparam integer CW_COUNT_W = 13;
  localparam [9:0] CW_SYMS = 10'd544;
  localparam [9:0] LINE_SYMS = 10'd100;
  localparam [2:0] SETTLE_CYCLES = 3'd4;

  // The anchor line holds the marker codeword start at offset 4. Framing
  // is loaded three or four lines after it, the decision latency.
  localparam [9:0] INIT_POS_EVEN = 10'd296;
  localparam [9:0] INIT_POS_ODD = 10'd396;

  // Put lanes in logical order
  reg [999:0] logical_word;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < BD_LANES; lane = lane + 1) begin
      logical_word[BD_LANE_W*lane+:BD_LANE_W] = aligned_s2[BD_LANE_W*inverse_map[3*lane+:3]+:BD_LANE_W];
    end
  end

  // Follow the line parity and codeword position from the anchor
  reg even_reg;
  reg [9:0] pos_reg;
  reg [CW_COUNT_W-1:0] cw_count;
  reg [2:0] settle;
  reg run;

  wire even = frame_init ? frame_age : even_reg;
  wire [9:0] pos = frame_init ? (frame_age ? INIT_POS_ODD : INIT_POS_EVEN) : pos_reg;
  wire [9:0] pos_after = pos + LINE_SYMS;
  wire start_at_zero = (pos == 10'd0);
  wire start_inside = (pos_after > CW_SYMS);
  wire cw_start = start_at_zero || start_inside;
  // Take the offset modulo 128, since 544 - pos is under 100 here
  wire [6:0] start_dist = 7'd32 - pos[6:0];
  wire [6:0] start_off = start_at_zero ? 7'd0 : start_dist;
  wire [9:0] pos_next = (pos_after >= CW_SYMS) ? (pos_after - CW_SYMS) : pos_after;

  wire [    3:0] period_log2 = (cfg_rx_mk_period_log2 < BD_MK_PERIOD_LOG2_MIN) ? BD_MK_PERIOD_LOG2_MIN :
      (cfg_rx_mk_period_log2 > 4'd13) ? 4'd13 : cfg_rx_mk_period_log2;
  wire [CW_COUNT_W-1:0] period_mask = ({{(CW_COUNT_W - 1) {1'b0}}, 1'b1} << period_log2) - 1'b1;
  wire [CW_COUNT_W-1:0] cw_count_cur = frame_init ? {CW_COUNT_W{1'b0}} : cw_count;
  wire [CW_COUNT_W-1:0] cw_count_new = cw_count_cur + 1'b1;
  wire marker = ((cw_count_new & period_mask) == {CW_COUNT_W{1'b0}});

  wire settled = (settle == SETTLE_CYCLES);
  wire run_now = aligned && (run || (settled && cw_start));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_reg <= 1'b0;
      pos_reg <= 10'd0;
      cw_count <= {CW_COUNT_W{1'b0}};
      settle <= 3'd0;
      run <= 1'b0;
    end else begin
      even_reg <= !even;
      pos_reg  <= pos_next;
      cw_count <= cw_start ? cw_count_new : cw_count_cur;
      if (!aligned || frame_init) settle <= 3'd0;
      else if (!settled) settle <= settle + 3'd1;
      run <= run_now;
    end
  end

  // Destripe into a line
  reg  [ 39:0] residue;
  wire [ 39:0] residue_next;
  wire [999:0] line;
  bd_lane_destripe_map u_map (
      .word       (logical_word),
      .even       (even),
      .residue_in (residue),
      .sym        (line),
      .residue_out(residue_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue <= 40'd0;
      bd_lane_rx_valid <= 1'b0;
      bd_lane_rx_cw_start <= 1'b0;
      bd_lane_rx_cw_off <= 7'd0;
      bd_lane_rx_cw_marker <= 1'b0;
    end else begin
      residue <= residue_next;
      bd_lane_rx_valid <= run_now;
      bd_lane_rx_cw_start <= run_now && cw_start;
      bd_lane_rx_cw_off <= run_now ? start_off : 7'd0;
      bd_lane_rx_cw_marker <= run_now && cw_start && marker;
    end
  end

  always @(posedge clk) begin
    bd_lane_rx_sym <= line;
  end

endmodule
