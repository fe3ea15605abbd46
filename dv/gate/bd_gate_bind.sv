// Observer binding for netlists
`timescale 1ps / 1fs

// Connect ports of bd_fcor only, because a netlist keeps no other names
bind bd_fcor bd_top_observer #(
    .SYMS(100)
) u_top_observer (
    .clk(clk),
    .rst_n(rst_n),
    .bd_fsyn_dly_sym(bd_fsyn_dly_sym),
    .bd_fsyn_dly_valid(bd_fsyn_dly_valid),
    .bd_fsyn_dly_cw_start(bd_fsyn_dly_cw_start),
    .bd_fsyn_dly_cw_off(bd_fsyn_dly_cw_off),
    .bd_fsyn_dly_cw_marker(bd_fsyn_dly_cw_marker),
    .bd_fsyn_raw_sym(bd_fsyn_raw_sym),
    .bd_fsyn_raw_valid(bd_fsyn_raw_valid),
    .bd_fsyn_raw_cw_start(bd_fsyn_raw_cw_start),
    .bd_fsyn_raw_cw_off(bd_fsyn_raw_cw_off),
    .bd_fsyn_raw_cw_marker(bd_fsyn_raw_cw_marker),
    .cfg_bypass(cfg_bypass),
    .bd_fcor_beat(bd_fcor_beat),
    .bd_fcor_beat_valid(bd_fcor_beat_valid),
    .bd_fcor_beat_poison(bd_fcor_beat_poison),
    .bd_fcor_beat_first(bd_fcor_beat_first),
    .bd_fcor_beat_reseed(bd_fcor_beat_reseed),
    .bd_fcor_beat_byp(bd_fcor_beat_byp),
    .bd_fcor_byp_valid(bd_fcor_byp_valid),
    .bd_fcor_byp_bad(bd_fcor_byp_bad)
);
