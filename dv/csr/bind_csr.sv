// Checker binding for the register block

bind bd_csr bd_csr_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .pslverr     (pslverr),
    .prdata      (prdata),
    .irq         (irq),
    .irq_status  (irq_status),
    .irq_enable  (irq_enable),
    .irq_clear   (irq_clear),
    .time_now    (time_now),
    .time_incr   (time_incr),
    .time_load   (time_load)
);
