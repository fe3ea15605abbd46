// Crossing run handshake

module bd_cdc_link (
    input  wire clk_core,
    input  wire rst_core_n,
    input  wire clk_rx,
    input  wire rst_rx_n,
    output wire wr_run,
    output wire rd_run
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_cdc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = 4;
  localparam [1:0] C_SETTLE = 2'd0;
  localparam [1:0] C_DOWN = 2'd1;
  localparam [1:0] C_UP = 2'd2;
  localparam [1:0] C_RUN = 2'd3;

  // Core side
  reg [1:0] core_state;
  reg [CNT_W-1:0] core_count;
  wire wr_run_core;
  wire core_up = (core_state == C_UP) || (core_state == C_RUN);

  // Hold the run request low for a settle time after reset or a drop, so the
  // receive side always sees it, and start only after the write side stopped.
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_state <= C_SETTLE;
      core_count <= {CNT_W{1'b0}};
    end else begin
      case (core_state)
        C_SETTLE: begin
          core_count <= core_count + 1'b1;
          if (core_count == BD_CDC_SETTLE[CNT_W-1:0] - 1'b1) core_state <= C_DOWN;
        end
        C_DOWN: if (!wr_run_core) core_state <= C_UP;
        C_UP:   if (wr_run_core) core_state <= C_RUN;
        default:
        if (!wr_run_core) begin
          core_state <= C_SETTLE;
          core_count <= {CNT_W{1'b0}};
        end
      endcase
    end
  end

  // Stop reading in the same cycle the write side is seen to stop, because its
  // pointer may jump to zero then
  assign rd_run = (core_state == C_RUN) && wr_run_core;

  // Receive side
  reg [CNT_W-1:0] rx_count;
  reg wr_state;
  wire core_up_rx;
  wire rx_settled = (rx_count == BD_CDC_SETTLE[CNT_W-1:0]);

  // Stay stopped after reset for longer than the core takes to see the drop
  // and clear its read pointer, so a restart always begins at zero on both sides
  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      rx_count <= {CNT_W{1'b0}};
      wr_state <= 1'b0;
    end else begin
      if (!rx_settled) rx_count <= rx_count + 1'b1;
      wr_state <= rx_settled && core_up_rx;
    end
  end

  // Stop writing in the same cycle the core is seen to stop, because its
  // pointer may jump to zero then
  assign wr_run = wr_state && core_up_rx;

  // Cross the run levels
  bd_sync_bit u_up_sync (
      .clk  (clk_rx),
      .rst_n(rst_rx_n),
      .d    (core_up),
      .q    (core_up_rx)
  );

  bd_sync_bit u_run_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (wr_state),
      .q    (wr_run_core)
  );

endmodule
