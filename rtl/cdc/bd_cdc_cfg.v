// Configuration crossing

module bd_cdc_cfg #(
    parameter integer         W     = 8,
    parameter         [W-1:0] RESET = {W{1'b0}}
) (
    input  wire         clk_core,
    input  wire         rst_core_n,
    input  wire [W-1:0] cfg_core,
    input  wire         clk_rx,
    input  wire         rst_rx_cross_n,
    output reg  [W-1:0] bd_cdc_cfg_rx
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
  wire ack_core;
  wire core_settled = (settle == BD_CDC_SETTLE[SETTLE_W-1:0]);

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      hold <= RESET;
      req <= 1'b0;
      settle <= {SETTLE_W{1'b0}};
    end else begin
      if (!core_settled) settle <= settle + 1'b1;
      if (core_settled && ack_core == req) begin
        hold <= cfg_core;
        req  <= !req;
      end
    end
  end

  // Copy on the receive side. A core reset returns this copy to its reset value
  // at once, because it clears the held value while a copy may be in progress.
  wire req_rx;
  reg  seen;

  always @(posedge clk_rx or negedge rst_rx_cross_n) begin
    if (!rst_rx_cross_n) begin
      seen <= 1'b0;
      bd_cdc_cfg_rx <= RESET;
    end else if (req_rx != seen) begin
      seen <= req_rx;
      bd_cdc_cfg_rx <= hold;
    end
  end

  bd_sync_bit u_req_sync (
      .clk  (clk_rx),
      .rst_n(rst_rx_cross_n),
      .d    (req),
      .q    (req_rx)
  );

  bd_sync_bit u_ack_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (seen),
      .q    (ack_core)
  );

endmodule
