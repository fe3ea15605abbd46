// Message crossing FIFO

module bd_cdc_msg (
    clk_rx,
    rst_rx_n,
    rst_rx_cross_n,
    wr_run,
    bd_pcs_snoop_valid,
    bd_pcs_snoop_msg,
    bd_fcor_uncorr,
    bd_fcor_byp_valid,
    bd_fcor_byp_bad,
    msg_ovf_rx,
    clk_core,
    rst_core_n,
    rst_core_cross_n,
    rd_run,
    bd_cdc_nack_valid,
    bd_cdc_nack_msg,
    bd_cdc_uncorr,
    bd_cdc_verdict_valid,
    bd_cdc_verdict_bad
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_cdc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = BD_CDC_AW;

  // Entry fields: NACK flag, message, uncorrectable flag, bypass verdict and its result
  localparam integer MSG_LSB = 1;
  localparam integer UNCORR_BIT = MSG_LSB + BD_MSG_W;
  localparam integer VERDICT_BIT = UNCORR_BIT + 1;
  localparam integer BAD_BIT = VERDICT_BIT + 1;
  localparam integer ENTRY_W = BAD_BIT + 1;

  input wire clk_rx;
  input wire rst_rx_n;
  input wire rst_rx_cross_n;
  input wire wr_run;

  // events in the recovered clock
  input wire bd_pcs_snoop_valid;
  input wire [BD_MSG_W-1:0] bd_pcs_snoop_msg;
  input wire bd_fcor_uncorr;
  input wire bd_fcor_byp_valid;
  input wire bd_fcor_byp_bad;
  output reg msg_ovf_rx;

  // events in the core clock
  input wire clk_core;
  input wire rst_core_n;
  input wire rst_core_cross_n;
  input wire rd_run;
  output reg bd_cdc_nack_valid;
  output reg [BD_MSG_W-1:0] bd_cdc_nack_msg;
  output reg bd_cdc_uncorr;
  output reg bd_cdc_verdict_valid;
  output reg bd_cdc_verdict_bad;

  // Pointer pair
  wire [AW-1:0] wr_addr;
  wire wr_full;

  // Only the full flag matters for messages
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW:0] wr_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AW-1:0] rd_addr;
  wire [AW:0] rd_fill;
  wire any = bd_pcs_snoop_valid || bd_fcor_uncorr || bd_fcor_byp_valid;
  wire wr_en = wr_run && any && !wr_full;
  wire rd_pop = rd_run && (rd_fill != {(AW + 1) {1'b0}});

  bd_cdc_ptr #(
      .AW(AW)
  ) u_ptr (
      .wr_clk  (clk_rx),
      .wr_rst_n(rst_rx_cross_n),
      .wr_inc  (wr_en),
      .wr_addr (wr_addr),
      .wr_full (wr_full),
      .wr_level(wr_level),
      .rd_clk  (clk_core),
      .rd_rst_n(rst_core_cross_n),
      .rd_inc  (rd_pop),
      .rd_addr (rd_addr),
      .rd_fill (rd_fill)
  );

  // Store one entry per cycle with any event
  reg [ENTRY_W-1:0] mem[0:BD_CDC_DEPTH-1];

  always @(posedge clk_rx) begin
    if (wr_en)
      mem[wr_addr] <= {
        bd_fcor_byp_bad, bd_fcor_byp_valid, bd_fcor_uncorr, bd_pcs_snoop_msg, bd_pcs_snoop_valid
      };
  end

  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) msg_ovf_rx <= 1'b0;
    else if (wr_run && any && wr_full) msg_ovf_rx <= 1'b1;
  end

  // Replay events in order on the core side
  wire [ENTRY_W-1:0] head = mem[rd_addr];

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      bd_cdc_nack_valid <= 1'b0;
      bd_cdc_nack_msg <= {BD_MSG_W{1'b0}};
      bd_cdc_uncorr <= 1'b0;
      bd_cdc_verdict_valid <= 1'b0;
      bd_cdc_verdict_bad <= 1'b0;
    end else begin
      bd_cdc_nack_valid <= rd_pop && head[0];
      if (rd_pop && head[0]) bd_cdc_nack_msg <= head[MSG_LSB+:BD_MSG_W];
      bd_cdc_uncorr <= rd_pop && head[UNCORR_BIT];
      bd_cdc_verdict_valid <= rd_pop && head[VERDICT_BIT];
      bd_cdc_verdict_bad <= rd_pop && head[VERDICT_BIT] && head[BAD_BIT];
    end
  end

endmodule
