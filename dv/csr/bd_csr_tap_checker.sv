// Statistics tap checker

module bd_csr_tap_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        open_q,
    input wire [13:0] carry_q,
    input wire [23:0] bd_csr_tap_frame,
    input wire [15:0] bd_csr_tap_bytes,
    input wire [ 1:0] bd_csr_tap_retry
);

  default clocking cb @(posedge clk);
  endclocking

  // Sum the frames by status and by size bin
  function automatic int count(input int first, input int last);
    int n = 0;
    for (int i = first; i <= last; i++) n += int'(bd_csr_tap_frame[2*i+:2]);
    return n;
  endfunction

  wire [3:0] by_status = 4'(count(0, 3) + count(11, 11)) + {2'd0, bd_csr_tap_retry};
  wire [4:0] by_bin = 5'(count(4, 10));

  // At most two frames end in one beat
  a_two_ends :
  assert property (disable iff (!rst_n) by_status <= 4'd2);

  // A binned frame is also counted by its status
  a_bin_has_status :
  assert property (disable iff (!rst_n) by_bin <= {1'b0, by_status});

  // Bytes come only with good frames
  a_bytes_with_ok :
  assert property (disable iff (!rst_n) bd_csr_tap_frame[1:0] == 2'd0 |-> bd_csr_tap_bytes == 16'd0);

  // No length is carried while no frame is open. The carried length is one stage
  // behind the open flag.
  a_carry_closed :
  assert property (disable iff (!rst_n) $past(rst_n) && !$past(open_q) |-> carry_q == 14'd0);

endmodule
