// Receive event counters

module bd_cdc_rxcnt (
    clk_rx,
    rst_rx_n,
    rx_events,
    clk_core,
    rst_core_cross_n,
    bd_cdc_rxcnt_snap,
    bd_cdc_rxcnt_fresh
);

  parameter integer N = 4;
  parameter integer EV_W = 8;

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_cdc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = BD_CDC_CNT_W;
  localparam integer SETTLE_W = 4;

  input wire clk_rx;
  input wire rst_rx_n;
  input wire [N*EV_W-1:0] rx_events;
  input wire clk_core;
  input wire rst_core_cross_n;
  output reg [N*CNT_W-1:0] bd_cdc_rxcnt_snap;
  output reg bd_cdc_rxcnt_fresh;

  // Count events
  reg [N*EV_W-1:0] events_s1;
  reg [N*CNT_W-1:0] count;
  integer i;

  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      events_s1 <= {N * EV_W{1'b0}};
      count <= {N * CNT_W{1'b0}};
    end else begin
      events_s1 <= rx_events;
      for (i = 0; i < N; i = i + 1) begin
        count[CNT_W*i+:CNT_W] <= count[CNT_W*i+:CNT_W] + {{(CNT_W - EV_W) {1'b0}}, events_s1[EV_W*i+:EV_W]};
      end
    end
  end

  // Take a new snapshot once the last one was acknowledged
  reg [N*CNT_W-1:0] snap;
  reg req;
  reg [SETTLE_W-1:0] settle;
  wire ack_rx;
  wire rx_settled = (settle == BD_CDC_SETTLE[SETTLE_W-1:0]);

  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      snap <= {N * CNT_W{1'b0}};
      req <= 1'b0;
      settle <= {SETTLE_W{1'b0}};
    end else begin
      if (!rx_settled) settle <= settle + 1'b1;
      if (rx_settled && ack_rx == req) begin
        snap <= count;
        req  <= !req;
      end
    end
  end

  // Copy the snapshot on the core side. An RX reset clears this side too, because
  // it clears the snapshot while a copy may be in progress.
  wire req_core;
  reg  seen;

  always @(posedge clk_core or negedge rst_core_cross_n) begin
    if (!rst_core_cross_n) begin
      seen <= 1'b0;
      bd_cdc_rxcnt_snap <= {N * CNT_W{1'b0}};
      bd_cdc_rxcnt_fresh <= 1'b0;
    end else begin
      bd_cdc_rxcnt_fresh <= (req_core != seen);
      if (req_core != seen) begin
        seen <= req_core;
        bd_cdc_rxcnt_snap <= snap;
      end
    end
  end

  bd_sync_bit u_req_sync (
      .clk  (clk_core),
      .rst_n(rst_core_cross_n),
      .d    (req),
      .q    (req_core)
  );

  bd_sync_bit u_ack_sync (
      .clk  (clk_rx),
      .rst_n(rst_rx_n),
      .d    (seen),
      .q    (ack_rx)
  );

endmodule
