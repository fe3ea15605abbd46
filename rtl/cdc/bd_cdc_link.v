// Crossing reset and run handshake

module bd_cdc_link (
    input  wire clk_core,
    input  wire rst_core_n,
    input  wire clk_rx,
    input  wire rst_rx_n,
    output wire rst_core_cross_n,
    output wire rst_rx_cross_n,
    output wire wr_run,
    output wire rd_run
);

  // Bring each reset into the other domain
  wire rx_in_core_n;
  wire core_in_rx_n;

  // Nothing here acts on the first cycle after release
  /* verilator lint_off UNUSEDSIGNAL */
  wire rx_in_core_first;
  wire core_in_rx_first;
  /* verilator lint_on UNUSEDSIGNAL */

  bd_sync_reset u_rx_in_core (
      .clk      (clk_core),
      .rst_in_n (rst_rx_n),
      .rst_out_n(rx_in_core_n),
      .first_out(rx_in_core_first)
  );

  bd_sync_reset u_core_in_rx (
      .clk      (clk_rx),
      .rst_in_n (rst_core_n),
      .rst_out_n(core_in_rx_n),
      .first_out(core_in_rx_first)
  );

  // Either reset clears both pointers, their synchronizers and both run flags
  // asynchronously, so no side can act on a pointer cleared by the other. A cleared
  // pointer needs two edges to pass a synchronizer, so the two assert paths must
  // arrive within one cycle of each other.
  assign rst_core_cross_n = rst_core_n && rx_in_core_n;
  assign rst_rx_cross_n   = rst_rx_n && core_in_rx_n;

  // Flag the read side out of reset
  reg rd_ready;

  always @(posedge clk_core or negedge rst_core_cross_n) begin
    if (!rst_core_cross_n) rd_ready <= 1'b0;
    else rd_ready <= 1'b1;
  end

  // Write only once the read side is seen ready, so both pointers start at zero
  bd_sync_bit u_ready_sync (
      .clk  (clk_rx),
      .rst_n(rst_rx_cross_n),
      .d    (rd_ready),
      .q    (wr_run)
  );

  // Read once the write side is seen running
  bd_sync_bit u_run_sync (
      .clk  (clk_core),
      .rst_n(rst_core_cross_n),
      .d    (wr_run),
      .q    (rd_run)
  );

endmodule
