// Word crossing proof harness

module bd_cdc_word_formal #(
    parameter integer SRC_HALF = 2,
    parameter integer DST_HALF = 3,
    parameter integer W = 3
) (
    input wire [W-1:0] src_next,
    input wire src_reset_req,
    input wire dst_reset_req
);

  // Clocks at a fixed rational ratio, free starting phase
  reg [3:0] src_phase;
  reg [3:0] dst_phase;
  reg src_clk;
  reg dst_clk;

  always @($global_clock) begin
    src_phase <= (src_phase == SRC_HALF - 1) ? 4'd0 : src_phase + 4'd1;
    dst_phase <= (dst_phase == DST_HALF - 1) ? 4'd0 : dst_phase + 4'd1;
    if (src_phase == SRC_HALF - 1) src_clk <= !src_clk;
    if (dst_phase == DST_HALF - 1) dst_clk <= !dst_clk;
  end

  always @(*) begin
    assume (src_phase < SRC_HALF);
    assume (dst_phase < DST_HALF);
  end

  // Resets: held from the start, then asserted at any step, each alone or both together,
  // and released on a falling edge of their own clock
  reg src_rst_n = 1'b0;
  reg dst_rst_n = 1'b0;
  wire src_fall = (src_phase == SRC_HALF - 1) && src_clk;
  wire dst_fall = (dst_phase == DST_HALF - 1) && dst_clk;

  always @($global_clock) begin
    if (src_reset_req) src_rst_n <= 1'b0;
    else if (src_fall) src_rst_n <= 1'b1;
    if (dst_reset_req) dst_rst_n <= 1'b0;
    else if (dst_fall) dst_rst_n <= 1'b1;
  end

  // Source word, a register of the source domain
  reg [W-1:0] src_word;

  always @(posedge src_clk) src_word <= src_next;

  // Design under proof
  wire [W-1:0] dst_word;

  bd_cdc_cfg #(
      .W    (W),
      .RESET({W{1'b0}})
  ) u_word (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_word (src_word),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_word (dst_word)
  );

  // Note whether a chosen word was ever presented by the source
  (* anyconst *) reg [W-1:0] witness;
  reg presented = 1'b0;

  always @($global_clock) begin
    if (src_rst_n && src_word == witness) presented <= 1'b1;
  end

  // The destination shows only the reset value or a word the source presented whole
  always @(*) begin
    if (dst_rst_n && dst_word == witness && witness != {W{1'b0}}) assert (presented);
    cover (dst_rst_n && dst_word == witness && witness == {W{1'b1}});
  end

endmodule
