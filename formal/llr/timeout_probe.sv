// Retry timeout count while live

module bd_llr_timeout_probe (
    live,
    timeout_count
);

  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  input wire live;
  input wire [BD_LLR_TIMEOUT_W-1:0] timeout_count;

  // Show the count only while it can fire a replay. The miter compares this wire of the two
  // copies, which proves that their counts agree whenever the send session is live.
  (* keep *)
  wire [BD_LLR_TIMEOUT_W-1:0] live_count = live ? timeout_count : {BD_LLR_TIMEOUT_W{1'b0}};

endmodule

bind bd_llr_tx bd_llr_timeout_probe u_timeout_probe (
    .live         (live),
    .timeout_count(timeout_count)
);
