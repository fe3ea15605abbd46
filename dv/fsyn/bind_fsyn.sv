// Bind the syndrome unit checker

bind bd_fsyn bd_fsyn_checker #(
    .SYMS  (SYMS),
    .BUF_D (BUF_D),
    .ADDR_W(BUF_ADDR_W)
) u_fsyn_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bd_lane_rx_valid    (bd_lane_rx_valid),
    .bd_lane_rx_cw_start (bd_lane_rx_cw_start),
    .bd_lane_rx_cw_off   (bd_lane_rx_cw_off),
    .bd_fsyn_syn_valid   (bd_fsyn_syn_valid),
    .bd_fsyn_dly_valid   (bd_fsyn_dly_valid),
    .bd_fsyn_dly_cw_start(bd_fsyn_dly_cw_start),
    .buf_wr_en           (u_cwbuf.wr_en),
    .buf_rd_en           (u_cwbuf.rd_en),
    .buf_wr_addr         (buf_wr_addr_q),
    .buf_rd_addr         (buf_rd_addr)
);
