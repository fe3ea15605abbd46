// Lane TX striping, BIP and PRBS31

module bd_lane_tx_stripe (
    clk,
    rst_n,
    bd_fenc_sym,
    bd_fenc_cw_start,
    bd_fenc_cw_off,
    bd_fenc_cw_marker,
    inj_s2,
    cfg_prbs_tx_en,
    bip,
    lane_tx
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_LINE_W-1:0] bd_fenc_sym;
  input wire bd_fenc_cw_start;
  input wire [BD_LANE_CW_OFF_W-1:0] bd_fenc_cw_off;
  input wire bd_fenc_cw_marker;
  input wire [BD_LINE_W-1:0] inj_s2;
  input wire cfg_prbs_tx_en;
  output wire [BD_LANES * BD_LANE_BIP_W-1:0] bip;
  output reg [BD_LINE_W-1:0] lane_tx;

  localparam [6:0] LAST_START_OFF = 7'd96;

  // Register the line from fenc
  reg [999:0] sym_s1;
  reg [999:0] sym_s2;
  reg         cw_start_s1;
  reg [  6:0] cw_off_s1;
  reg         cw_marker_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_start_s1 <= 1'b0;
      cw_off_s1 <= 7'd0;
      cw_marker_s1 <= 1'b0;
    end else begin
      cw_start_s1 <= bd_fenc_cw_start;
      cw_off_s1 <= bd_fenc_cw_off;
      cw_marker_s1 <= bd_fenc_cw_marker;
    end
  end

  always @(posedge clk) begin
    sym_s1 <= bd_fenc_sym;
    sym_s2 <= sym_s1;
  end

  // Find the line parity from the codeword start offset
  reg            even_s2;
  wire           even_s1 = cw_start_s1 ? !cw_off_s1[2] : !even_s2;

  // Tag the first symbol of every lane in a marker codeword
  reg            tail_s2;
  reg     [99:0] tag_s1;
  reg     [99:0] tag_s2;
  wire           marker_start_s1 = cw_start_s1 && cw_marker_s1;
  integer        k;
  integer        n;
  always @(*) begin
    for (k = 0; k < BD_LINE_SYMS; k = k + 1) begin
      tag_s1[k] = (marker_start_s1 && (k >= {25'd0, cw_off_s1}) && (k < {25'd0, cw_off_s1} + 8)) || (tail_s2 && (k < 4));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_s2 <= 1'b0;
      tail_s2 <= 1'b0;
      tag_s2  <= 100'd0;
    end else begin
      even_s2 <= even_s1;
      tail_s2 <= marker_start_s1 && (cw_off_s1 == LAST_START_OFF);
      tag_s2  <= tag_s1;
    end
  end

  // Stripe data, error pattern and tags
  reg  [ 39:0] data_residue;
  reg  [ 39:0] inj_residue;
  wire [ 39:0] data_residue_next;
  wire [ 39:0] inj_residue_next;
  wire [ 39:0] tag_residue_unused;
  wire [999:0] data_word;
  wire [999:0] inj_word;
  wire [999:0] tag_word;
  reg  [999:0] tag_sym;

  always @(*) begin
    tag_sym = 1000'd0;
    for (n = 0; n < BD_LINE_SYMS; n = n + 1) tag_sym[10*n] = tag_s2[n];
  end

  bd_lane_stripe_map u_data_map (
      .sym        (sym_s2),
      .even       (even_s2),
      .residue_in (data_residue),
      .word       (data_word),
      .residue_out(data_residue_next)
  );

  bd_lane_stripe_map u_inj_map (
      .sym        (inj_s2),
      .even       (even_s2),
      .residue_in (inj_residue),
      .word       (inj_word),
      .residue_out(inj_residue_next)
  );

  bd_lane_stripe_map u_tag_map (
      .sym        (tag_sym),
      .even       (even_s2),
      .residue_in (40'd0),
      .word       (tag_word),
      .residue_out(tag_residue_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_residue <= 40'd0;
      inj_residue  <= 40'd0;
    end else begin
      data_residue <= data_residue_next;
      inj_residue  <= inj_residue_next;
    end
  end

  // Send nothing before the first codeword
  // The line registers above carry no reset, so whatever they hold from before a reset is
  // kept off the lanes until the first codeword start reaches the output stage.
  reg run_s2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_s2 <= 1'b0;
    else if (cw_start_s1) run_s2 <= 1'b1;
  end
  wire send_s2 = run_s2 || cfg_prbs_tx_en;

  // Per lane BIP, PRBS31 and output
  genvar lane;
  generate
    for (lane = 0; lane < BD_LANES; lane = lane + 1) begin : g_lane
      wire    [124:0] tags = tag_word[BD_LANE_W*lane+:BD_LANE_W];
      reg     [  6:0] mark_pos;
      integer         i;
      always @(*) begin
        mark_pos = 7'd0;
        for (i = 0; i < BD_LANE_W; i = i + 1) begin
          if (tags[i]) mark_pos = i[6:0];
        end
      end

      // TX never checks its own BIP
      /* verilator lint_off PINCONNECTEMPTY */
      bd_lane_bip u_bip (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear         (1'b0),
          .word          (data_word[BD_LANE_W*lane+:BD_LANE_W]),
          .mark          (|tags),
          .mark_pos      (mark_pos),
          .bip_done      (bip[8*lane+:8]),
          .bip_done_valid()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      reg  [ 30:0] prbs_hist;
      wire [124:0] prbs_word;
      wire [ 30:0] prbs_hist_next;
      bd_lane_prbs31 u_prbs (
          .hist     (prbs_hist),
          .word     (prbs_word),
          .hist_next(prbs_hist_next)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) prbs_hist <= 31'h7FFF_FFFF ^ (31'd1 << (3 * lane));
        else prbs_hist <= prbs_hist_next;
      end

      // Clear the lane at once on reset
      wire [BD_LANE_W-1:0] payload = cfg_prbs_tx_en ? prbs_word : data_word[BD_LANE_W*lane+:BD_LANE_W];
      wire [BD_LANE_W-1:0] lane_word = send_s2 ? payload ^ inj_word[BD_LANE_W*lane+:BD_LANE_W] :
          {BD_LANE_W{1'b0}};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) lane_tx[BD_LANE_W*lane+:BD_LANE_W] <= {BD_LANE_W{1'b0}};
        else lane_tx[BD_LANE_W*lane+:BD_LANE_W] <= lane_word;
      end
    end
  endgenerate

endmodule
