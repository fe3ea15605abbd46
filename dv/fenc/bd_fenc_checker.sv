// Encoder protocol checker

module bd_fenc_checker #(
    parameter int SYMS = 100
) (
    input logic clk,
    input logic rst_n,
    input logic bd_lane_tx_beat_valid,
    input logic bd_fenc_req,
    input logic bd_fenc_req_first,
    input logic bd_fenc_cw_start,
    input logic [6:0] bd_fenc_cw_off
);
  localparam int LOOP = 7;
  localparam int LEAD = 10;
  localparam int PERIOD = 25 * 544 / SYMS;

  // Track requests since the last first-beat request
  int reqs_since_first;
  int cycles;
  logic [PERIOD-1:0] req_window;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reqs_since_first <= -1;
      cycles <= 0;
      req_window <= '0;
    end else begin
      cycles <= cycles + 1;
      req_window <= {req_window[PERIOD-2:0], bd_fenc_req};
      if (bd_fenc_req_first) reqs_since_first <= 1;
      else if (bd_fenc_req && reqs_since_first >= 0) reqs_since_first <= reqs_since_first + 1;
    end
  end

  // First-beat requests are requests
  a_first_is_req :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fenc_req_first |-> bd_fenc_req);

  // Five requests per codeword
  a_five_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fenc_req_first && reqs_since_first >= 0 |-> reqs_since_first == 5);

  // 125 requests in every schedule period
  a_period_rate :
  assert property (@(posedge clk) disable iff (!rst_n) cycles > PERIOD |-> $countones(
      req_window
  ) == 125);

  // Beats arrive exactly one request loop after their request
  a_beat_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles > LOOP |-> bd_lane_tx_beat_valid == $past(
      bd_fenc_req, LOOP
  ));

  // A codeword leaves a fixed time after its first-beat request
  a_start_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cycles > LEAD |-> bd_fenc_cw_start == $past(
      bd_fenc_req_first, LEAD
  ));

  // Codeword starts sit on multiples of four symbols
  a_start_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fenc_cw_start |-> bd_fenc_cw_off[1:0] == 2'd0 && int'(bd_fenc_cw_off) < SYMS);
endmodule
