// MAC receive bypass beat hold

module bd_mrx_hold (
    clk,
    rst_n,
    bd_cdc_valid,
    bd_cdc_words,
    bd_cdc_ctrl,
    bd_cdc_poison,
    bd_cdc_first,
    bd_cdc_byp,
    bd_cdc_age,
    time_now,
    bd_mrx_hold_valid,
    bd_mrx_hold_words,
    bd_mrx_hold_ctrl,
    bd_mrx_hold_poison,
    bd_mrx_hold_first,
    bd_mrx_hold_byp,
    bd_mrx_hold_age,
    bd_mrx_hold_time
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // beat stream from the crossing
  input wire bd_cdc_valid;
  input wire [BD_WORDS_W-1:0] bd_cdc_words;
  input wire [BD_WORDS_PER_BEAT-1:0] bd_cdc_ctrl;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_cdc_poison;
  input wire bd_cdc_first;
  input wire bd_cdc_byp;
  input wire [BD_BLOCKS_PER_BEAT * BD_MRX_AGE_W-1:0] bd_cdc_age;
  input wire [BD_TIME_W-1:0] time_now;

  // beat stream with bypass beats held back, and the arrival time of each beat
  output wire bd_mrx_hold_valid;
  output wire [BD_WORDS_W-1:0] bd_mrx_hold_words;
  output wire [BD_WORDS_PER_BEAT-1:0] bd_mrx_hold_ctrl;
  output wire [BD_BLOCKS_PER_BEAT-1:0] bd_mrx_hold_poison;
  output wire bd_mrx_hold_first;
  output wire bd_mrx_hold_byp;
  output wire [BD_BLOCKS_PER_BEAT * BD_MRX_AGE_W-1:0] bd_mrx_hold_age;
  output wire [BD_TIME_W-1:0] bd_mrx_hold_time;

  // Hold bypass beats until their codeword's verdict has crossed, less the cycle that
  // delineation takes before it applies the verdict. A beat that follows a held beat is held as
  // well, so a mode switch never reorders the stream.
  localparam integer HOLD_DEPTH = BD_MRX_BYP_DELAY - 1;
  reg [HOLD_DEPTH-1:0] hold_valid;
  reg [BD_MRX_HOLD_W-1:0] hold_beat[0:HOLD_DEPTH-1];
  reg [BD_TIME_W-1:0] hold_time[0:HOLD_DEPTH-1];
  localparam integer AT_CTRL = BD_WORDS_W;
  localparam integer AT_POISON = AT_CTRL + BD_WORDS_PER_BEAT;
  localparam integer AT_FIRST = AT_POISON + BD_BLOCKS_PER_BEAT;
  localparam integer AT_BYP = AT_FIRST + 1;
  localparam integer AT_AGE = AT_BYP + 1;
  wire [BD_MRX_HOLD_W-1:0] in_beat = {
    bd_cdc_age, bd_cdc_byp, bd_cdc_first, bd_cdc_poison, bd_cdc_ctrl, bd_cdc_words
  };
  wire hold_in = bd_cdc_valid & (bd_cdc_byp | (|hold_valid));
  wire hold_out = hold_valid[HOLD_DEPTH-1];
  wire [BD_MRX_HOLD_W-1:0] beat_s0 = hold_out ? hold_beat[HOLD_DEPTH-1] : in_beat;
  integer h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_valid <= {HOLD_DEPTH{1'b0}};
    else hold_valid <= {hold_valid[HOLD_DEPTH-2:0], hold_in};
  end

  // Held beats keep their arrival time for the stamp, and need no reset
  always @(posedge clk) begin
    hold_beat[0] <= in_beat;
    hold_time[0] <= time_now;
    for (h = 1; h < HOLD_DEPTH; h = h + 1) begin
      hold_beat[h] <= hold_beat[h-1];
      hold_time[h] <= hold_time[h-1];
    end
  end

  // Pass the held beat, else the arriving one
  assign bd_mrx_hold_valid  = hold_out | (bd_cdc_valid & ~hold_in);
  assign bd_mrx_hold_words  = beat_s0[0+:BD_WORDS_W];
  assign bd_mrx_hold_ctrl   = beat_s0[AT_CTRL+:BD_WORDS_PER_BEAT];
  assign bd_mrx_hold_poison = beat_s0[AT_POISON+:BD_BLOCKS_PER_BEAT];
  assign bd_mrx_hold_first  = beat_s0[AT_FIRST];
  assign bd_mrx_hold_byp    = beat_s0[AT_BYP];
  assign bd_mrx_hold_age    = beat_s0[AT_AGE+:BD_BLOCKS_PER_BEAT*BD_MRX_AGE_W];
  assign bd_mrx_hold_time   = hold_out ? hold_time[HOLD_DEPTH-1] : time_now;

endmodule
