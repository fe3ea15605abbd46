// PCS receive path

module bd_pcs_rx (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1027:0] bd_fcor_beat,
    input  wire          bd_fcor_beat_valid,
    input  wire          bd_fcor_beat_poison,
    input  wire          bd_fcor_beat_first,
    input  wire          bd_fcor_beat_reseed,
    input  wire          bd_fcor_beat_byp,
    input  wire [  11:0] bd_fcor_beat_age,
    input  wire          bd_lane_rx_align,
    output reg  [1023:0] bd_pcs_rx_words,
    output reg  [  15:0] bd_pcs_rx_ctrl,
    output reg  [   3:0] bd_pcs_rx_poison,
    output reg           bd_pcs_rx_valid,
    output reg           bd_pcs_rx_first,
    output reg           bd_pcs_rx_byp,
    output reg  [  11:0] bd_pcs_rx_age,
    output reg           bd_pcs_rx_local_fault,
    output reg           bd_pcs_rx_remote_fault,
    output reg  [   2:0] bd_pcs_ev_bad_block,
    output reg  [   4:0] bd_pcs_ev_msg_drop
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_pcs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BLOCKS = BD_BLOCKS_PER_BEAT;
  localparam integer HOLD_W = 4;
  localparam [63:0] ERROR_WORD = {60'd0, BD_T_ERROR};

  // Track scrambler lock
  reg scr_ok;
  reg [57:0] scr_state;
  wire known = bd_lane_rx_align && (scr_ok || bd_fcor_beat_reseed);
  wire [57:0] scr_used = bd_fcor_beat_reseed ? BD_SCR_SEED : scr_state;
  wire [1023:0] key;
  wire [57:0] scr_next;

  bd_pcs_key u_key (
      .state     (scr_used),
      .key       (key),
      .state_next(scr_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_ok <= 1'b0;
      scr_state <= BD_SCR_SEED;
    end else begin
      if (!bd_lane_rx_align) scr_ok <= 1'b0;
      else if (bd_fcor_beat_valid && bd_fcor_beat_reseed) scr_ok <= 1'b1;
      if (bd_fcor_beat_valid) scr_state <= scr_next;
    end
  end

  // Descramble the block payloads
  reg [1027:0] plain;
  integer q;

  always @(*) begin
    plain = bd_fcor_beat;
    for (q = 0; q < BLOCKS; q = q + 1) begin
      plain[BD_BLOCK_W*q+1+:256] = bd_fcor_beat[BD_BLOCK_W*q+1+:256] ^ key[256*q+:256];
    end
  end

  reg [1027:0] beat_s1;
  reg valid_s1;
  reg known_s1;
  reg poison_s1;
  reg first_s1;
  reg byp_s1;
  reg [11:0] age_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      known_s1 <= 1'b0;
      poison_s1 <= 1'b0;
      first_s1 <= 1'b0;
      byp_s1 <= 1'b0;
      age_s1 <= 12'd0;
    end else begin
      valid_s1 <= bd_fcor_beat_valid;
      known_s1 <= known;
      poison_s1 <= bd_fcor_beat_poison;
      first_s1 <= bd_fcor_beat_first;
      byp_s1 <= bd_fcor_beat_byp;
      age_s1 <= bd_fcor_beat_age;
    end
  end

  always @(posedge clk) begin
    beat_s1 <= plain;
  end

  // Decode the four blocks
  wire [1023:0] dec_words;
  wire [  15:0] dec_ctrl;
  wire [   3:0] dec_bad;
  wire [  11:0] dec_drop;
  wire [  15:0] dec_fault;
  genvar b;

  generate
    for (b = 0; b < BLOCKS; b = b + 1) begin : g_dec
      bd_pcs_dec u_dec (
          .block       (beat_s1[BD_BLOCK_W*b+:BD_BLOCK_W]),
          .words       (dec_words[256*b+:256]),
          .ctrl        (dec_ctrl[4*b+:4]),
          .bad         (dec_bad[b]),
          .drop        (dec_drop[3*b+:3]),
          .fault_remote(dec_fault[4*b+:4])
      );
    end
  endgenerate

  // Count bad blocks and dropped messages
  wire [2:0] bad_count = {2'd0, dec_bad[0]} + {2'd0, dec_bad[1]} + {2'd0, dec_bad[2]}
      + {2'd0, dec_bad[3]};
  wire [4:0] drop_count = {2'd0, dec_drop[2:0]} + {2'd0, dec_drop[5:3]} + {2'd0, dec_drop[8:6]}
      + {2'd0, dec_drop[11:9]};
  wire fault_seen = valid_s1 && known_s1 && !poison_s1 && (dec_fault != 16'd0);

  // Register the decoded beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_pcs_rx_ctrl <= 16'd0;
      bd_pcs_rx_poison <= 4'd0;
      bd_pcs_rx_valid <= 1'b0;
      bd_pcs_rx_first <= 1'b0;
      bd_pcs_rx_byp <= 1'b0;
      bd_pcs_rx_age <= 12'd0;
      bd_pcs_ev_bad_block <= 3'd0;
      bd_pcs_ev_msg_drop <= 5'd0;
    end else begin
      bd_pcs_rx_valid <= valid_s1;
      bd_pcs_rx_first <= first_s1;
      bd_pcs_rx_byp   <= byp_s1;
      bd_pcs_rx_age   <= age_s1;
      if (known_s1) begin
        bd_pcs_rx_ctrl   <= dec_ctrl;
        bd_pcs_rx_poison <= dec_bad | {BLOCKS{poison_s1}};
      end else begin
        bd_pcs_rx_ctrl   <= 16'hFFFF;
        bd_pcs_rx_poison <= 4'hF;
      end
      bd_pcs_ev_bad_block <= (valid_s1 && known_s1 && !poison_s1) ? bad_count : 3'd0;
      bd_pcs_ev_msg_drop  <= (valid_s1 && known_s1 && !poison_s1) ? drop_count : 5'd0;
    end
  end

  always @(posedge clk) begin
    bd_pcs_rx_words <= known_s1 ? dec_words : {BD_WORDS_PER_BEAT{ERROR_WORD}};
  end

  // Hold remote fault for a few beats after the last fault word
  reg [HOLD_W-1:0] fault_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_hold <= {HOLD_W{1'b0}};
      bd_pcs_rx_remote_fault <= 1'b0;
      bd_pcs_rx_local_fault <= 1'b1;
    end else begin
      // Keep local fault until the descrambler has its seed, so the partner sends nothing that would be lost
      bd_pcs_rx_local_fault <= !(bd_lane_rx_align && (scr_ok || (bd_fcor_beat_valid && bd_fcor_beat_reseed)));
      if (!bd_lane_rx_align) begin
        fault_hold <= {HOLD_W{1'b0}};
        bd_pcs_rx_remote_fault <= 1'b0;
      end else if (fault_seen) begin
        fault_hold <= BD_PCS_FAULT_HOLD[HOLD_W-1:0];
        bd_pcs_rx_remote_fault <= 1'b1;
      end else if (valid_s1 && fault_hold != {HOLD_W{1'b0}}) begin
        fault_hold <= fault_hold - 1'b1;
        bd_pcs_rx_remote_fault <= (fault_hold != {{(HOLD_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

endmodule
