// Word crossing by hold and toggle

module bd_cdc_cfg #(
    parameter integer         W     = 8,
    parameter         [W-1:0] RESET = {W{1'b0}}
) (
    input  wire         src_clk,
    input  wire         src_rst_n,
    input  wire [W-1:0] src_word,
    input  wire         dst_clk,
    input  wire         dst_rst_n,
    output reg  [W-1:0] dst_word
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_cdc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SETTLE_W = 4;

  // Hold a copy while it crosses
  reg [W-1:0] hold;
  reg req;
  reg [SETTLE_W-1:0] settle;
  wire ack_src;
  wire src_settled = (settle == BD_CDC_SETTLE[SETTLE_W-1:0]);

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      req <= 1'b0;
      settle <= {SETTLE_W{1'b0}};
    end else begin
      if (!src_settled) settle <= settle + 1'b1;
      if (src_settled && ack_src == req) req <= !req;
    end
  end

  // The held word has no reset. A source reset may toggle the request back, so the
  // destination can copy the word once more, and the word must not move under it.
  // It is next written only after the settle time, when that copy is long done.
  always @(posedge src_clk) begin
    if (src_settled && ack_src == req) hold <= src_word;
  end

  // Copy on the destination side
  wire req_dst;
  reg  seen;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      seen <= 1'b0;
      dst_word <= RESET;
    end else if (req_dst != seen) begin
      seen <= req_dst;
      dst_word <= hold;
    end
  end

  bd_sync_bit u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (req),
      .q    (req_dst)
  );

  bd_sync_bit u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (seen),
      .q    (ack_src)
  );

endmodule
