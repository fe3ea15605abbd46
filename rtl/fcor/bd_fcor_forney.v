// fcor root ranking and verdict

module bd_fcor_forney #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fcor_ch_valid_s1,
    bd_fcor_ch_chunk_s1,
    bd_fcor_ch_deg_s1,
    bd_fcor_ch_fail_s1,
    bd_fcor_ch_skip_s1,
    bd_fcor_ch_bank_s1,
    bd_fcor_ch_root_s1,
    bd_fcor_ch_lo_s1,
    bd_fcor_ch_wv_s1,
    bd_fcor_fy_valid_s2,
    bd_fcor_fy_rank_s2,
    bd_fcor_fy_fits_s2,
    bd_fcor_fy_lo_s2,
    bd_fcor_fy_wv_s2,
    bd_fcor_fy_wr_en,
    bd_fcor_fy_wr_bank,
    bd_fcor_fy_wr_chunk,
    bd_fcor_fy_done,
    bd_fcor_fy_done_bank,
    bd_fcor_fy_done_bad,
    bd_fcor_uncorr,
    bd_fcor_ev_corr_cw,
    bd_fcor_ev_uncorr_cw,
    bd_fcor_ev_corr_sym,
    bd_fcor_ev_lane_sym
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS = bd_fcor_positions(SYMS);
  localparam integer CHUNKS = BD_CW_SYMS / POS;
  localparam integer CHUNK_IDX_W = $clog2(CHUNKS);
  localparam integer CHUNK_W = POS * BD_SYM_W;

  input wire clk;
  input wire rst_n;
  input wire bd_fcor_ch_valid_s1;
  input wire [CHUNK_IDX_W-1:0] bd_fcor_ch_chunk_s1;
  input wire [BD_FCOR_DEG_W-1:0] bd_fcor_ch_deg_s1;
  input wire bd_fcor_ch_fail_s1;
  input wire bd_fcor_ch_skip_s1;
  input wire bd_fcor_ch_bank_s1;
  input wire [POS-1:0] bd_fcor_ch_root_s1;
  input wire [CHUNK_W-1:0] bd_fcor_ch_lo_s1;
  input wire [CHUNK_W-1:0] bd_fcor_ch_wv_s1;
  output reg bd_fcor_fy_valid_s2;
  output reg [POS*BD_FCOR_RANK_W-1:0] bd_fcor_fy_rank_s2;
  output reg [POS-1:0] bd_fcor_fy_fits_s2;
  output reg [CHUNK_W-1:0] bd_fcor_fy_lo_s2;
  output reg [CHUNK_W-1:0] bd_fcor_fy_wv_s2;
  output wire bd_fcor_fy_wr_en;
  output wire bd_fcor_fy_wr_bank;
  output wire [CHUNK_IDX_W-1:0] bd_fcor_fy_wr_chunk;
  output reg bd_fcor_fy_done;
  output reg bd_fcor_fy_done_bank;
  output reg bd_fcor_fy_done_bad;
  output reg bd_fcor_uncorr;
  output reg bd_fcor_ev_corr_cw;
  output reg bd_fcor_ev_uncorr_cw;
  output reg [BD_FCOR_CORR_W-1:0] bd_fcor_ev_corr_sym;
  output reg [BD_FCOR_LANE_SYM_W-1:0] bd_fcor_ev_lane_sym;

  localparam integer CNT_W = 8;
  localparam integer LANE_CNT_W = BD_FCOR_LANE_CNT_W;
  localparam integer LANE_W = BD_FCOR_LANE_SYM_W;
  localparam integer LANE_ROWS = POS / BD_LANES;
  localparam integer LAST_CHUNK_I = CHUNKS - 1;
  localparam [CHUNK_IDX_W-1:0] LAST_CHUNK = LAST_CHUNK_I[CHUNK_IDX_W-1:0];
  localparam [CNT_W-1:0] SLOT_LIMIT = BD_FCOR_SLOTS[CNT_W-1:0];

  // Rank stage
  reg  [       CHUNK_IDX_W-1:0] chunk_s2;
  reg  [     BD_FCOR_DEG_W-1:0] deg_s2;
  reg                           fail_s2;
  reg                           skip_s2;
  reg                           bank_s2;
  reg  [             CNT_W-1:0] count_s2;
  reg  [            LANE_W-1:0] lane_s2;
  reg  [         POS*CNT_W-1:0] prefix;
  reg  [POS*BD_FCOR_RANK_W-1:0] rank_c;
  reg  [               POS-1:0] fits_c;
  reg  [            LANE_W-1:0] lane_c;

  // Write stage
  reg                           valid_s3;
  reg  [       CHUNK_IDX_W-1:0] chunk_s3;
  reg                           bank_s3;

  // Verdict accumulation
  reg  [             CNT_W-1:0] count_acc;
  reg  [            LANE_W-1:0] lane_acc;
  wire [             CNT_W-1:0] count_total;
  wire [            LANE_W-1:0] lane_total;
  wire                          verdict;
  wire                          bad;

  // Count the roots before each position
  always @(*) begin : l_prefix
    integer p;
    integer span;
    prefix = {POS * CNT_W{1'b0}};
    for (p = 0; p < POS; p = p + 1) prefix[CNT_W*p] = bd_fcor_ch_root_s1[p];
    for (span = 1; span < POS; span = span * 2) begin
      for (p = POS - 1; p >= span; p = p - 1) begin
        prefix[CNT_W*p+:CNT_W] = prefix[CNT_W*p+:CNT_W] + prefix[CNT_W*(p-span)+:CNT_W];
      end
    end
    for (p = 0; p < POS; p = p + 1) begin
      rank_c[BD_FCOR_RANK_W*p+:BD_FCOR_RANK_W] = prefix[CNT_W*p+:BD_FCOR_RANK_W] -
          {{(BD_FCOR_RANK_W - 1) {1'b0}}, bd_fcor_ch_root_s1[p]};
      fits_c[p] = bd_fcor_ch_root_s1[p] && (prefix[CNT_W*p+:CNT_W] <= SLOT_LIMIT);
    end
  end

  // Count the roots of each lane
  always @(*) begin : l_lane
    integer l;
    integer r;
    for (l = 0; l < BD_LANES; l = l + 1) begin
      lane_c[LANE_CNT_W*l+:LANE_CNT_W] = {LANE_CNT_W{1'b0}};
      for (r = 0; r < LANE_ROWS; r = r + 1) begin
        lane_c[LANE_CNT_W*l+:LANE_CNT_W] = lane_c[LANE_CNT_W*l+:LANE_CNT_W] +
            {{(LANE_CNT_W - 1) {1'b0}}, bd_fcor_ch_root_s1[BD_LANES*r+l]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fcor_fy_valid_s2 <= 1'b0;
      chunk_s2 <= {CHUNK_IDX_W{1'b0}};
      deg_s2 <= {BD_FCOR_DEG_W{1'b0}};
      fail_s2 <= 1'b0;
      skip_s2 <= 1'b0;
      bank_s2 <= 1'b0;
    end else begin
      bd_fcor_fy_valid_s2 <= bd_fcor_ch_valid_s1;
      chunk_s2 <= bd_fcor_ch_chunk_s1;
      deg_s2 <= bd_fcor_ch_deg_s1;
      fail_s2 <= bd_fcor_ch_fail_s1;
      skip_s2 <= bd_fcor_ch_skip_s1;
      bank_s2 <= bd_fcor_ch_bank_s1;
    end
  end

  always @(posedge clk) begin
    if (bd_fcor_ch_valid_s1) begin
      bd_fcor_fy_rank_s2 <= rank_c;
      bd_fcor_fy_fits_s2 <= fits_c;
      bd_fcor_fy_lo_s2 <= bd_fcor_ch_lo_s1;
      bd_fcor_fy_wv_s2 <= bd_fcor_ch_wv_s1;
      count_s2 <= prefix[CNT_W*(POS-1)+:CNT_W];
      lane_s2 <= lane_c;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      chunk_s3 <= {CHUNK_IDX_W{1'b0}};
      bank_s3  <= 1'b0;
    end else begin
      valid_s3 <= bd_fcor_fy_valid_s2;
      chunk_s3 <= chunk_s2;
      bank_s3  <= bank_s2;
    end
  end

  assign bd_fcor_fy_wr_en    = valid_s3;
  assign bd_fcor_fy_wr_bank  = bank_s3;
  assign bd_fcor_fy_wr_chunk = chunk_s3;

  // Accumulate the root counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_acc <= {CNT_W{1'b0}};
      lane_acc  <= {LANE_W{1'b0}};
    end else if (bd_fcor_fy_valid_s2) begin
      count_acc <= (chunk_s2 == {CHUNK_IDX_W{1'b0}} ? {CNT_W{1'b0}} : count_acc) + count_s2;
      lane_acc  <= (chunk_s2 == {CHUNK_IDX_W{1'b0}} ? {LANE_W{1'b0}} : lane_acc) + lane_s2;
    end
  end

  // Judge the codeword on its last chunk
  assign count_total = count_acc + count_s2;
  assign lane_total = lane_acc + lane_s2;
  assign verdict = bd_fcor_fy_valid_s2 && chunk_s2 == LAST_CHUNK;
  assign bad = fail_s2 || count_total != {{(CNT_W - BD_FCOR_DEG_W) {1'b0}}, deg_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fcor_fy_done      <= 1'b0;
      bd_fcor_fy_done_bank <= 1'b0;
      bd_fcor_fy_done_bad  <= 1'b0;
      bd_fcor_uncorr       <= 1'b0;
      bd_fcor_ev_corr_cw   <= 1'b0;
      bd_fcor_ev_uncorr_cw <= 1'b0;
      bd_fcor_ev_corr_sym  <= {BD_FCOR_CORR_W{1'b0}};
      bd_fcor_ev_lane_sym  <= {LANE_W{1'b0}};
    end else begin
      bd_fcor_fy_done <= verdict;
      bd_fcor_fy_done_bank <= bank_s2;
      bd_fcor_fy_done_bad <= bad;
      bd_fcor_uncorr <= verdict && !skip_s2 && bad;
      bd_fcor_ev_corr_cw <= verdict && !skip_s2 && !bad && count_total != {CNT_W{1'b0}};
      bd_fcor_ev_uncorr_cw <= verdict && !skip_s2 && bad;
      bd_fcor_ev_corr_sym  <= (verdict && !skip_s2 && !bad) ?
          count_total[BD_FCOR_CORR_W-1:0] : {BD_FCOR_CORR_W{1'b0}};
      bd_fcor_ev_lane_sym <= (verdict && !skip_s2 && !bad) ? lane_total : {LANE_W{1'b0}};
    end
  end

endmodule
