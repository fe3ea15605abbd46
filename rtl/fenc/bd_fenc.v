// RS(544,514) encoder

module bd_fenc #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_lane_tx_beat,
    bd_lane_tx_beat_valid,
    bd_lane_tx_beat_marker,
    bd_lane_tx_beat_mark,
    bd_fenc_req,
    bd_fenc_req_first,
    bd_fenc_sym,
    bd_fenc_cw_start,
    bd_fenc_cw_off,
    bd_fenc_cw_marker,
    bd_fenc_ts_fire
);

  // Shared includes hold constants for every unit, so unused ones are waived
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fenc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_BEAT_W-1:0] bd_lane_tx_beat;
  input wire bd_lane_tx_beat_valid;
  input wire bd_lane_tx_beat_marker;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_lane_tx_beat_mark;
  output reg bd_fenc_req;
  output reg bd_fenc_req_first;
  output wire [SYMS*BD_SYM_W-1:0] bd_fenc_sym;
  output wire bd_fenc_cw_start;
  output wire [BD_FENC_OFF_W-1:0] bd_fenc_cw_off;
  output wire bd_fenc_cw_marker;
  output wire [BD_FENC_FIRE_W-1:0] bd_fenc_ts_fire;

  localparam integer PAR_W = BD_FENC_PAR_W;
  localparam integer POS_W = BD_FENC_POS_W;
  localparam integer END_W = BD_FENC_END_W;
  localparam integer INDEX_W = BD_FENC_INDEX_W;
  localparam [POS_W-1:0] CW_SYMS = BD_CW_SYMS[POS_W-1:0];
  localparam [END_W-1:0] LINE_SYMS = SYMS[END_W-1:0];

  // Hold each line position until its description starts, five cycles before it leaves
  localparam integer POS_PIPE = BD_FENC_REQ_LEAD - 4;
  localparam integer DESC_STAGE = POS_PIPE - 1;

  // Advance the schedule one line a cycle
  reg [POS_W-1:0] sched_pos_q;
  wire [END_W-1:0] sched_end = {1'b0, sched_pos_q} + LINE_SYMS;
  wire sched_wrap = sched_end > {1'b0, CW_SYMS};
  wire [POS_W-1:0] sched_pos_next = sched_wrap || sched_end == {1'b0, CW_SYMS} ?
      sched_end[POS_W-1:0] - CW_SYMS : sched_end[POS_W-1:0];

  // Test whether a codeword symbol falls in the line at pos
  function automatic in_line;
    input [POS_W-1:0] pos;
    input [POS_W-1:0] sym;
    begin
      in_line = sym >= pos && {1'b0, sym} < {1'b0, pos} + LINE_SYMS;
    end
  endfunction

  // Request the beat whose first symbol falls in the scheduled line
  reg               req_hit;
  reg [INDEX_W-1:0] req_index;
  always @* begin
    req_hit   = 1'b1;
    req_index = 3'd0;
    if (sched_pos_q == 10'd0 || sched_wrap) req_index = 3'd0;
    else if (in_line(sched_pos_q, BD_FENC_BEAT1_SYM)) req_index = 3'd1;
    else if (in_line(sched_pos_q, BD_FENC_BEAT2_SYM)) req_index = 3'd2;
    else if (in_line(sched_pos_q, BD_FENC_BEAT3_SYM)) req_index = 3'd3;
    else if (in_line(sched_pos_q, BD_FENC_BEAT4_SYM)) req_index = 3'd4;
    else req_hit = 1'b0;
  end

  reg [INDEX_W-1:0] req_index_q;
  reg [POS_W-1:0] pos_pipe_q[0:POS_PIPE-1];
  reg [POS_PIPE-1:0] live_pipe_q;
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_pos_q <= 10'd0;
      bd_fenc_req <= 1'b0;
      bd_fenc_req_first <= 1'b0;
      req_index_q <= 3'd0;
      live_pipe_q <= {POS_PIPE{1'b0}};
      for (stage = 0; stage < POS_PIPE; stage = stage + 1) pos_pipe_q[stage] <= 10'd0;
    end else begin
      sched_pos_q <= sched_pos_next;
      bd_fenc_req <= req_hit;
      bd_fenc_req_first <= req_hit && req_index == 3'd0;
      req_index_q <= req_index;
      live_pipe_q <= {live_pipe_q[POS_PIPE-2:0], 1'b1};
      pos_pipe_q[0] <= sched_pos_q;
      for (stage = 1; stage < POS_PIPE; stage = stage + 1) pos_pipe_q[stage] <= pos_pipe_q[stage-1];
    end
  end

  // Expect each beat exactly one request loop after its request
  reg [BD_TX_REQ_LOOP-1:0] arr_pipe_q;
  reg [INDEX_W-1:0] arr_index_q[0:BD_TX_REQ_LOOP-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_pipe_q <= {BD_TX_REQ_LOOP{1'b0}};
      for (stage = 0; stage < BD_TX_REQ_LOOP; stage = stage + 1) arr_index_q[stage] <= 3'd0;
    end else begin
      arr_pipe_q <= {arr_pipe_q[BD_TX_REQ_LOOP-2:0], bd_fenc_req};
      arr_index_q[0] <= req_index_q;
      for (stage = 1; stage < BD_TX_REQ_LOOP; stage = stage + 1)
      arr_index_q[stage] <= arr_index_q[stage-1];
    end
  end

  wire                      arr_en = arr_pipe_q[BD_TX_REQ_LOOP-1];
  wire [       INDEX_W-1:0] arr_index = arr_index_q[BD_TX_REQ_LOOP-1];

  // Take a missing beat as zeros
  wire                      beat_ok = arr_en && bd_lane_tx_beat_valid;
  wire [     BD_BEAT_W-1:0] beat_in = beat_ok ? bd_lane_tx_beat : {BD_BEAT_W{1'b0}};
  wire [BD_FENC_TAIL_W-1:0] beat_tail;

  // Compute parity from codeword-aligned chunks. Below 52 symbols a cycle beats come at
  // least PAR_STEPS cycles apart, so each chunk is folded in over several narrower steps.
  localparam integer PAR_STEPS = (SYMS >= 52) ? 1 : 102 / SYMS;
  wire [PAR_W-1:0] parity;
  generate
    if (PAR_STEPS == 1) begin : g_par_beat
      bd_fenc_par u_par (
          .clk               (clk),
          .rst_n             (rst_n),
          .bd_fenc_beat_en   (arr_en),
          .bd_fenc_beat_index(arr_index),
          .bd_fenc_beat      (beat_in),
          .bd_fenc_beat_tail (beat_tail),
          .bd_fenc_parity    (parity)
      );
    end else begin : g_par_step
      bd_fenc_par_step #(
          .STEPS(PAR_STEPS)
      ) u_par (
          .clk               (clk),
          .rst_n             (rst_n),
          .bd_fenc_beat_en   (arr_en),
          .bd_fenc_beat_index(arr_index),
          .bd_fenc_beat      (beat_in),
          .bd_fenc_beat_tail (beat_tail),
          .bd_fenc_parity    (parity)
      );
    end
  endgenerate

  // Cut the beats into lines
  wire [SYMS*BD_SYM_W-1:0] msg_s2;
  wire [BD_FENC_POS_W-1:0] pos_s2;
  wire live_s2;
  wire start_s2;
  wire [BD_FENC_OFF_W-1:0] off_s2;
  wire [BD_FENC_CNT_W-1:0] a_par_s2;
  wire [BD_FENC_POS_W-1:0] par_shift_s2;
  wire marker_s2;
  wire [BD_FENC_FIRES_W-1:0] fire_s2;

  bd_fenc_window #(
      .SYMS(SYMS)
  ) u_window (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bd_fenc_beat_en       (arr_en),
      .bd_fenc_beat_ok       (beat_ok),
      .bd_fenc_beat          (beat_in),
      .bd_lane_tx_beat_marker(bd_lane_tx_beat_marker),
      .bd_lane_tx_beat_mark  (bd_lane_tx_beat_mark),
      .bd_fenc_line_live     (live_pipe_q[DESC_STAGE]),
      .bd_fenc_line_pos      (pos_pipe_q[DESC_STAGE]),
      .bd_fenc_beat_tail     (beat_tail),
      .bd_fenc_msg_s2        (msg_s2),
      .bd_fenc_pos_s2        (pos_s2),
      .bd_fenc_live_s2       (live_s2),
      .bd_fenc_start_s2      (start_s2),
      .bd_fenc_off_s2        (off_s2),
      .bd_fenc_a_par_s2      (a_par_s2),
      .bd_fenc_par_shift_s2  (par_shift_s2),
      .bd_fenc_marker_s2     (marker_s2),
      .bd_fenc_fire_s2       (fire_s2)
  );

  // Insert the parity and mask the line
  bd_fenc_insert #(
      .SYMS(SYMS)
  ) u_insert (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_fenc_msg_s2      (msg_s2),
      .bd_fenc_pos_s2      (pos_s2),
      .bd_fenc_live_s2     (live_s2),
      .bd_fenc_start_s2    (start_s2),
      .bd_fenc_off_s2      (off_s2),
      .bd_fenc_a_par_s2    (a_par_s2),
      .bd_fenc_par_shift_s2(par_shift_s2),
      .bd_fenc_marker_s2   (marker_s2),
      .bd_fenc_fire_s2     (fire_s2),
      .bd_fenc_parity      (parity),
      .bd_fenc_sym         (bd_fenc_sym),
      .bd_fenc_cw_start    (bd_fenc_cw_start),
      .bd_fenc_cw_off      (bd_fenc_cw_off),
      .bd_fenc_cw_marker   (bd_fenc_cw_marker),
      .bd_fenc_ts_fire     (bd_fenc_ts_fire)
  );

endmodule
