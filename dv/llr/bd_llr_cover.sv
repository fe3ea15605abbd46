// llr replay cover points

module bd_llr_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        nack_ok,
    input logic        buffer_room,
    input logic        window_room,
    input logic [11:0] seq_next,
    input logic [11:0] seq_acked
);

  // The frames waiting for an ACK straddle the sequence wrap
  wire wrapped = seq_next < seq_acked;

  cp_nack_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) nack_ok && !buffer_room);

  cp_nack_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) nack_ok && !window_room);

  cp_nack_wrapped :
  cover property (@(posedge clk) disable iff (!rst_n) nack_ok && wrapped);

  // A NACK at the sequence wrap with the replay buffer full
  cp_nack_wrap_full :
  cover property (@(posedge clk) disable iff (!rst_n) nack_ok && wrapped && (!buffer_room || !window_room));

endmodule

bind bd_llr_tx bd_llr_cover u_llr_cover (.*);
