// Interrupt status

module bd_csr_irq (
    clk,
    rst_n,
    lock,
    align,
    local_fault,
    remote_fault,
    deg_alarm,
    uncorr,
    cdc_err,
    skew_err,
    credit_overflow,
    retry_timeout,
    clear,
    enable,
    bd_csr_irq_status,
    bd_csr_irq
);

  // Include the map constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOCK_W = BD_LANE_STATUS_LOCK_W;

  input wire clk;
  input wire rst_n;
  input wire [LOCK_W-1:0] lock;
  input wire align;
  input wire local_fault;
  input wire remote_fault;
  input wire deg_alarm;
  input wire uncorr;
  input wire cdc_err;
  input wire skew_err;
  input wire credit_overflow;
  input wire retry_timeout;
  input wire [BD_IRQ_W-1:0] clear;
  input wire [BD_IRQ_W-1:0] enable;
  output wire [BD_IRQ_W-1:0] bd_csr_irq_status;
  output wire bd_csr_irq;

  reg  [  LOCK_W-1:0] lock_q;
  reg                 align_q;
  reg                 local_fault_q;
  reg                 remote_fault_q;
  reg                 deg_alarm_q;
  reg                 cdc_err_q;
  reg                 skew_err_q;
  reg  [BD_IRQ_W-1:0] status_q;
  wire [BD_IRQ_W-1:0] event_now;

  // Detect edges of the status levels
  assign event_now[BD_IRQ_STATUS_LOCK_LOST_LSB] = |(lock_q & ~lock);
  assign event_now[BD_IRQ_STATUS_ALIGN_CHANGE_LSB] = align ^ align_q;
  assign event_now[BD_IRQ_STATUS_LOCAL_FAULT_LSB] = local_fault & ~local_fault_q;
  assign event_now[BD_IRQ_STATUS_REMOTE_FAULT_LSB] = remote_fault & ~remote_fault_q;
  assign event_now[BD_IRQ_STATUS_DEG_ALARM_LSB] = deg_alarm & ~deg_alarm_q;
  assign event_now[BD_IRQ_STATUS_UNCORR_LSB] = uncorr;
  assign event_now[BD_IRQ_STATUS_CDC_ERR_LSB] = cdc_err & ~cdc_err_q;
  assign event_now[BD_IRQ_STATUS_SKEW_ERR_LSB] = skew_err & ~skew_err_q;

  // Take the retry and credit alarms in every cycle they are high, because
  // back-to-back timeout pulses carry no edge between them
  assign event_now[BD_IRQ_STATUS_CREDIT_OVERFLOW_LSB] = credit_overflow;
  assign event_now[BD_IRQ_STATUS_RETRY_TIMEOUT_LSB] = retry_timeout;

  // Set on an event and clear on a written one, the event winning
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q         <= {LOCK_W{1'b0}};
      align_q        <= 1'b0;
      local_fault_q  <= 1'b0;
      remote_fault_q <= 1'b0;
      deg_alarm_q    <= 1'b0;
      cdc_err_q      <= 1'b0;
      skew_err_q     <= 1'b0;
      status_q       <= {BD_IRQ_W{1'b0}};
    end else begin
      lock_q         <= lock;
      align_q        <= align;
      local_fault_q  <= local_fault;
      remote_fault_q <= remote_fault;
      deg_alarm_q    <= deg_alarm;
      cdc_err_q      <= cdc_err;
      skew_err_q     <= skew_err;
      status_q       <= (status_q & ~clear) | event_now;
    end
  end

  assign bd_csr_irq_status = status_q;
  assign bd_csr_irq = |(status_q & enable);

endmodule
