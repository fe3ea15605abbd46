// fcor degraded error rate alarm

module bd_fcor_deg (
    clk,
    rst_n,
    bd_fcor_ev_corr_sym,
    cfg_deg_window,
    cfg_deg_set,
    cfg_deg_clr,
    bd_fcor_deg_alarm
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BD_FCOR_CORR_W-1:0] bd_fcor_ev_corr_sym;
  input wire [BD_FCOR_WINDOW_W-1:0] cfg_deg_window;
  input wire [BD_FCOR_LEVEL_W-1:0] cfg_deg_set;
  input wire [BD_FCOR_LEVEL_W-1:0] cfg_deg_clr;
  output reg bd_fcor_deg_alarm;

  localparam integer SUM_W = 17;
  localparam [SUM_W-1:0] SUM_MAX = {1'b1, {(SUM_W - 1) {1'b0}}};

  reg  [     31:0] window_cfg;
  reg  [     31:0] window_count;
  reg  [     31:0] window_last;
  reg              window_on;
  reg  [SUM_W-1:0] sum;
  wire [  SUM_W:0] total_raw;
  wire [SUM_W-1:0] total;
  wire             window_end;

  assign total_raw = {1'b0, sum} + {{(SUM_W - 4) {1'b0}}, bd_fcor_ev_corr_sym};
  assign total = total_raw > {1'b0, SUM_MAX} ? SUM_MAX : total_raw[SUM_W-1:0];
  assign window_end = window_count == window_last;

  // Hold the window bound a cycle ahead to keep the compare short
  // The setting is registered once more before the subtract, because it arrives late at the
  // unit boundary and is static in operation.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cfg  <= 32'd0;
      window_last <= 32'd0;
      window_on   <= 1'b0;
    end else begin
      window_cfg  <= cfg_deg_window;
      window_last <= window_cfg - 32'd1;
      window_on   <= window_cfg != 32'd0;
    end
  end

  // Count symbols over the window and judge at its end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count      <= 32'd0;
      sum               <= {SUM_W{1'b0}};
      bd_fcor_deg_alarm <= 1'b0;
    end else if (!window_on) begin
      window_count      <= 32'd0;
      sum               <= {SUM_W{1'b0}};
      bd_fcor_deg_alarm <= 1'b0;
    end else begin
      if (total > {1'b0, cfg_deg_set}) bd_fcor_deg_alarm <= 1'b1;
      else if (window_end && total < {1'b0, cfg_deg_clr}) bd_fcor_deg_alarm <= 1'b0;
      if (window_end) begin
        window_count <= 32'd0;
        sum          <= {SUM_W{1'b0}};
      end else begin
        window_count <= window_count + 32'd1;
        sum          <= total;
      end
    end
  end

endmodule
