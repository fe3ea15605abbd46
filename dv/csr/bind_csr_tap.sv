// Checker binding for the statistics tap

bind bd_csr_tap bd_csr_tap_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .open_q          (open_q),
    .carry_q         (carry_q),
    .bd_csr_tap_frame(bd_csr_tap_frame),
    .bd_csr_tap_bytes(bd_csr_tap_bytes),
    .bd_csr_tap_retry(bd_csr_tap_retry)
);
