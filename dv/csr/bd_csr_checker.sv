// Register block checker

module bd_csr_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pready,
    input wire        pslverr,
    input wire [31:0] prdata,
    input wire        irq,
    input wire [ 9:0] irq_status,
    input wire [ 9:0] irq_enable,
    input wire [ 9:0] irq_clear,
    input wire [79:0] time_now,
    input wire [31:0] time_incr,
    input wire        time_load
);

  default clocking cb @(posedge clk);
  endclocking

  // One wait state after every setup phase
  a_one_wait :
  assert property (disable iff (!rst_n) psel && !penable |=> !pready ##1 pready);

  // pready high only in the second access cycle or just after reset
  a_ready_source :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && pready |-> $past(
      psel && penable && !pready
  ));

  // An error response carries no data
  a_error_no_data :
  assert property (disable iff (!rst_n) pready && pslverr |-> prdata == 32'd0);

  // The interrupt line follows the enabled status bits
  a_irq_level :
  assert property (disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // A status bit stays set until a written one clears it
  a_irq_sticky :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) |-> (($past(
      irq_status
  ) & ~$past(
      irq_clear
  )) & ~irq_status) == 10'd0);

  // The time advances by the increment unless loaded
  a_time_step :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      time_load
  ) |-> time_now == $past(
      time_now
  ) + {48'd0, $past(
      time_incr
  )});

endmodule
