// PCS receive path

module bd_pcs_rx (
    clk,
    rst_n,
    bd_fcor_beat,
    bd_fcor_beat_valid,
    bd_fcor_beat_poison,
    bd_fcor_beat_first,
    bd_fcor_beat_reseed,
    bd_fcor_beat_byp,
    bd_fcor_beat_age,
    bd_fcor_byp_valid,
    bd_fcor_byp_bad,
    bd_lane_rx_align,
    bd_pcs_rx_words,
    bd_pcs_rx_ctrl,
    bd_pcs_rx_poison,
    bd_pcs_rx_valid,
    bd_pcs_rx_first,
    bd_pcs_rx_byp,
    bd_pcs_rx_idle,
    bd_pcs_rx_age,
    bd_pcs_rx_local_fault,
    bd_pcs_rx_remote_fault,
    bd_pcs_ev_bad_block,
    bd_pcs_ev_msg_drop
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  `include "bd_pcs.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BLOCKS = BD_BLOCKS_PER_BEAT;
  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer DATA_W = BD_PCS_BLOCK_DATA_W;
  localparam integer BLOCK_WORDS = BD_PCS_BLOCK_WORDS;
  localparam integer AGE_W = BLOCKS * BD_MRX_AGE_W;
  localparam integer DROP_W = BD_PCS_DROP_W;
  localparam integer BAD_W = BD_RXCNT_INVALID_BLOCK_INC_W;
  localparam integer DROPS_W = BD_RXCNT_MSG_DROP_INC_W;
  localparam integer HOLD_W = 4;
  localparam integer WAIT = BD_PCS_VERDICT_WAIT;
  localparam [BD_WORD_W-1:0] ERROR_WORD = {{(BD_WORD_W - BD_PCS_TYPE_W) {1'b0}}, BD_T_ERROR};
  localparam [BD_WORD_W-1:0] IDLE_WORD = {{(BD_WORD_W - BD_PCS_TYPE_W) {1'b0}}, BD_T_IDLE};

  input wire clk;
  input wire rst_n;

  // corrected beat
  input wire [BD_BEAT_W-1:0] bd_fcor_beat;
  input wire bd_fcor_beat_valid;
  input wire bd_fcor_beat_poison;
  input wire bd_fcor_beat_first;
  input wire bd_fcor_beat_reseed;
  input wire bd_fcor_beat_byp;
  input wire [AGE_W-1:0] bd_fcor_beat_age;
  input wire bd_fcor_byp_valid;
  input wire bd_fcor_byp_bad;
  input wire bd_lane_rx_align;

  // decoded beat
  output reg [BD_WORDS_W-1:0] bd_pcs_rx_words;
  output reg [WORDS-1:0] bd_pcs_rx_ctrl;
  output reg [BLOCKS-1:0] bd_pcs_rx_poison;
  output reg bd_pcs_rx_valid;
  output reg bd_pcs_rx_first;
  output reg bd_pcs_rx_byp;
  output reg bd_pcs_rx_idle;
  output reg [AGE_W-1:0] bd_pcs_rx_age;

  // fault state and events
  output reg bd_pcs_rx_local_fault;
  output reg bd_pcs_rx_remote_fault;
  output reg [BAD_W-1:0] bd_pcs_ev_bad_block;
  output reg [DROPS_W-1:0] bd_pcs_ev_msg_drop;

  // Track scrambler lock
  reg scr_ok;
  reg [BD_SCR_W-1:0] scr_state;
  wire known = bd_lane_rx_align && (scr_ok || bd_fcor_beat_reseed);
  wire [BD_SCR_W-1:0] scr_used = bd_fcor_beat_reseed ? BD_SCR_SEED : scr_state;
  wire [BD_WORDS_W-1:0] key;
  wire [BD_SCR_W-1:0] scr_next;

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
  reg [BD_BEAT_W-1:0] plain;
  integer q;

  always @(*) begin
    plain = bd_fcor_beat;
    for (q = 0; q < BLOCKS; q = q + 1) begin
      plain[BD_BLOCK_W*q+1+:DATA_W] = bd_fcor_beat[BD_BLOCK_W*q+1+:DATA_W] ^ key[DATA_W*q+:DATA_W];
    end
  end

  reg [BD_BEAT_W-1:0] beat_s1;
  reg valid_s1;
  reg known_s1;
  reg poison_s1;
  reg first_s1;
  reg byp_s1;
  reg [AGE_W-1:0] age_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      known_s1 <= 1'b0;
      poison_s1 <= 1'b0;
      first_s1 <= 1'b0;
      byp_s1 <= 1'b0;
      age_s1 <= {AGE_W{1'b0}};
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
  wire [BD_WORDS_W-1:0] dec_words;
  wire [WORDS-1:0] dec_ctrl;
  wire [BLOCKS-1:0] dec_invalid;
  wire [WORDS-1:0] dec_bad;
  wire [BLOCKS*DROP_W-1:0] dec_drop;
  wire [WORDS-1:0] dec_fault;
  genvar b;

  generate
    for (b = 0; b < BLOCKS; b = b + 1) begin : g_dec
      bd_pcs_dec u_dec (
          .block       (beat_s1[BD_BLOCK_W*b+:BD_BLOCK_W]),
          .words       (dec_words[DATA_W*b+:DATA_W]),
          .ctrl        (dec_ctrl[BLOCK_WORDS*b+:BLOCK_WORDS]),
          .invalid     (dec_invalid[b]),
          .bad         (dec_bad[BLOCK_WORDS*b+:BLOCK_WORDS]),
          .drop        (dec_drop[DROP_W*b+:DROP_W]),
          .fault_remote(dec_fault[BLOCK_WORDS*b+:BLOCK_WORDS])
      );
    end
  endgenerate

  // Count invalid blocks, bad words and dropped messages
  reg [BAD_W-1:0] bad_count;
  reg [DROPS_W-1:0] drop_count;
  integer c;

  always @(*) begin
    bad_count  = {BAD_W{1'b0}};
    drop_count = {DROPS_W{1'b0}};
    for (c = 0; c < BLOCKS; c = c + 1) begin
      bad_count  = bad_count + {{(BAD_W - 1) {1'b0}}, dec_invalid[c]};
      drop_count = drop_count + {{(DROPS_W - DROP_W) {1'b0}}, dec_drop[DROP_W*c+:DROP_W]};
    end
    for (c = 0; c < WORDS; c = c + 1) begin
      bad_count = bad_count + {{(BAD_W - 1) {1'b0}}, dec_bad[c]};
    end
  end

  // Word actions of the beat
  wire act_ok = valid_s1 && known_s1 && !poison_s1;
  wire beat_fault = act_ok && (dec_fault != {WORDS{1'b0}});
  wire [BAD_W-1:0] beat_bad = act_ok ? bad_count : {BAD_W{1'b0}};
  wire [DROPS_W-1:0] beat_drop = act_ok ? drop_count : {DROPS_W{1'b0}};

  // Hold the actions of bypass beats until their codeword's verdict is known
  reg [WAIT-1:0] wait_valid;
  reg [WAIT-1:0] wait_first;
  reg [WAIT-1:0] wait_fault;
  reg [WAIT*BAD_W-1:0] wait_bad;
  reg [WAIT*DROPS_W-1:0] wait_drop;
  reg [WAIT-1:0] verdict_seen;
  reg [WAIT-1:0] verdict_bad;
  reg cw_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= {WAIT{1'b0}};
      wait_first <= {WAIT{1'b0}};
      wait_fault <= {WAIT{1'b0}};
      wait_bad <= {WAIT * BAD_W{1'b0}};
      wait_drop <= {WAIT * DROPS_W{1'b0}};
      verdict_seen <= {WAIT{1'b0}};
      verdict_bad <= {WAIT{1'b0}};
    end else begin
      wait_valid <= {wait_valid[WAIT-2:0], valid_s1 && byp_s1};
      wait_first <= {wait_first[WAIT-2:0], first_s1};
      wait_fault <= {wait_fault[WAIT-2:0], beat_fault};
      wait_bad <= {wait_bad[(WAIT-1)*BAD_W-1:0], beat_bad};
      wait_drop <= {wait_drop[(WAIT-1)*DROPS_W-1:0], beat_drop};
      verdict_seen <= {verdict_seen[WAIT-2:0], bd_fcor_byp_valid};
      verdict_bad <= {verdict_bad[WAIT-2:0], bd_fcor_byp_bad};
    end
  end

  // Take the verdict seen since the first beat. Only this codeword's verdict
  // can fall in the window, as the one before comes by its first beat and the
  // next one at least six cycles after it. A missing verdict counts as bad.
  wire byp_valid = wait_valid[WAIT-1];
  wire byp_need = byp_valid && wait_first[WAIT-1];
  wire need_bad = (verdict_seen == {WAIT{1'b0}}) || ((verdict_seen & verdict_bad) != {WAIT{1'b0}});
  wire byp_drop = byp_need ? need_bad : cw_bad;
  wire byp_act = byp_valid && !byp_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_bad <= 1'b1;
    end else if (byp_need) begin
      cw_bad <= need_bad;
    end
  end

  // Merge the FEC and bypass actions. The decoder sends no beat for about 32
  // cycles when it leaves bypass, so the two paths never act in one cycle.
  wire now_valid = valid_s1 && !byp_s1;
  wire act_beat = now_valid || byp_valid;
  wire fault_seen = (now_valid && beat_fault) || (byp_act && wait_fault[WAIT-1]);
  wire [BAD_W-1:0] act_bad = now_valid ? beat_bad : byp_act ? wait_bad[(WAIT-1)*BAD_W+:BAD_W] : {BAD_W{1'b0}};
  wire [DROPS_W-1:0] act_drop = now_valid ? beat_drop :
      byp_act ? wait_drop[(WAIT-1)*DROPS_W+:DROPS_W] : {DROPS_W{1'b0}};

  // Flag a beat of IDLE words alone
  // The crossing deletes such beats between frames. It gets the flag with the beat,
  // because a compare of the whole beat behind its input delay does not fit the cycle.
  reg dec_idle;
  integer i;

  always @(*) begin
    dec_idle = known_s1 && !poison_s1 && !first_s1 && !byp_s1 && (dec_ctrl == {WORDS{1'b1}}) &&
        (dec_invalid == {BLOCKS{1'b0}});
    for (i = 0; i < WORDS; i = i + 1) begin
      if (dec_words[BD_WORD_W*i+:BD_WORD_W] != IDLE_WORD) dec_idle = 1'b0;
    end
  end

  // Register the decoded beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_pcs_rx_ctrl <= {WORDS{1'b0}};
      bd_pcs_rx_poison <= {BLOCKS{1'b0}};
      bd_pcs_rx_valid <= 1'b0;
      bd_pcs_rx_first <= 1'b0;
      bd_pcs_rx_byp <= 1'b0;
      bd_pcs_rx_idle <= 1'b0;
      bd_pcs_rx_age <= {AGE_W{1'b0}};
      bd_pcs_ev_bad_block <= {BAD_W{1'b0}};
      bd_pcs_ev_msg_drop <= {DROPS_W{1'b0}};
    end else begin
      bd_pcs_rx_valid <= valid_s1;
      bd_pcs_rx_first <= first_s1;
      bd_pcs_rx_byp   <= byp_s1;
      bd_pcs_rx_idle  <= dec_idle;
      bd_pcs_rx_age   <= age_s1;
      if (known_s1) begin
        bd_pcs_rx_ctrl   <= dec_ctrl;
        bd_pcs_rx_poison <= dec_invalid | {BLOCKS{poison_s1}};
      end else begin
        bd_pcs_rx_ctrl   <= {WORDS{1'b1}};
        bd_pcs_rx_poison <= {BLOCKS{1'b1}};
      end
      bd_pcs_ev_bad_block <= act_bad;
      bd_pcs_ev_msg_drop  <= act_drop;
    end
  end

  always @(posedge clk) begin
    bd_pcs_rx_words <= known_s1 ? dec_words : {WORDS{ERROR_WORD}};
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
      end else if (act_beat && fault_hold != {HOLD_W{1'b0}}) begin
        fault_hold <= fault_hold - 1'b1;
        bd_pcs_rx_remote_fault <= (fault_hold != {{(HOLD_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

endmodule
