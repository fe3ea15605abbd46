// Lane channel between two ports
`timescale 1ps / 1fs

module bd_top_channel #(
    parameter int DIR = 0
) (
    input  logic         clk,
    input  logic [999:0] lane_in,
    output logic [999:0] lane_out
);
  import bd_top_pkg::*;

  localparam int DEPTH = 40;
  localparam int W = 125;
  localparam int MAX_DELAY = 425;

  int skew[8] = '{default: 0};
  int offset[8] = '{default: 0};
  int perm[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
  bit cut = 0;
  int flip_period = 0;
  int flip_timer = 0;
  longint flips[8] = '{default: 0};
  bit [W-1:0] hist[8][DEPTH];
  int wr = 0;
  int delay = 0;
  bit [999:0] flight[MAX_DELAY+1];
  int flight_wr = 0;

  // Set skew in cycles, bit offset and the physical-to-logical lane map
  function automatic void configure(input int skew_in[8], input int offset_in[8], input int perm_in[8]);
    for (int l = 0; l < 8; l++) begin
      skew[l] = skew_in[l];
      offset[l] = offset_in[l];
      perm[l] = perm_in[l];
      bd_model_lane_delay(DIR, l, (skew[l] + delay) * W + offset[l]);
    end
  endfunction

  function automatic void straight();
    for (int l = 0; l < 8; l++) begin
      skew[l] = 0;
      offset[l] = 0;
      perm[l] = l;
      bd_model_lane_delay(DIR, l, delay * W);
    end
  endfunction

  // Set the line delay in cycles, the same on every lane and on top of the skew
  function automatic void set_delay(input int cycles);
    if (cycles < 0 || cycles > MAX_DELAY) $fatal(1, "channel delay %0d cycles is outside 0 to %0d", cycles, MAX_DELAY);
    delay = cycles;
    for (int l = 0; l < 8; l++) bd_model_lane_delay(DIR, l, (skew[l] + delay) * W + offset[l]);
  endfunction

  // Spoil the lane number of every marker of a period, 0 to stop. The model adds the change as a whole codeword, so
  // that the partner's decoder cannot correct the marker back.
  function automatic void spoil_markers(input int period);
    bd_model_spoil_markers(DIR, period);
  endfunction

  always @(posedge clk) begin
    bit [999:0] damaged;
    bit [999:0] shaped;
    bd_model_step(DIR, now_fs(), lane_in, damaged);

    // Flip raw bits for the PRBS checker
    if (flip_period > 0) begin
      flip_timer++;
      if (flip_timer >= flip_period) begin
        automatic int lane = $urandom_range(7);
        flip_timer = 0;
        damaged[W*lane+$urandom_range(W-1)] ^= 1'b1;
        flips[lane]++;
      end
    end

    // Delay each logical lane, then permute
    wr = (wr + 1) % DEPTH;
    for (int l = 0; l < 8; l++) hist[l][wr] = damaged[W*l+:W];
    for (int p = 0; p < 8; p++) begin
      automatic int l = perm[p];
      automatic int bits = skew[l] * W + offset[l];
      automatic int j = bits / W;
      automatic int o = bits % W;
      automatic bit [2*W-1:0] pair = {hist[l][(wr-j+DEPTH)%DEPTH], hist[l][(wr-j-1+DEPTH)%DEPTH]};
      shaped[W*p+:W] = pair[W-o+:W];
    end

    // Cut where the lanes enter the line, then delay
    flight_wr = (flight_wr + 1) % (MAX_DELAY + 1);
    flight[flight_wr] = cut ? '0 : shaped;
    lane_out <= flight[(flight_wr-delay+MAX_DELAY+1)%(MAX_DELAY+1)];
  end
endmodule
