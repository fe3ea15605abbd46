// Receive session flag while retry is on

module bd_llr_rx_up_probe (
    retry_on,
    rx_up
);

  input wire retry_on;
  input wire rx_up;

  // Show the flag only while retry is on, the only time that it is read. The miter compares
  // this wire of the two copies, which proves that their flags agree whenever retry is on.
  (* keep *)
  wire live_rx_up = retry_on && rx_up;

endmodule

bind bd_llr_sess bd_llr_rx_up_probe u_rx_up_probe (
    .retry_on(retry_on),
    .rx_up   (rx_up)
);
