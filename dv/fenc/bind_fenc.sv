// Bind the encoder checker

bind bd_fenc bd_fenc_checker #(
    .SYMS(SYMS)
) u_fenc_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .bd_lane_tx_beat_valid(bd_lane_tx_beat_valid),
    .bd_fenc_req          (bd_fenc_req),
    .bd_fenc_req_first    (bd_fenc_req_first),
    .bd_fenc_cw_start     (bd_fenc_cw_start),
    .bd_fenc_cw_off       (bd_fenc_cw_off)
);
