rtl/lane/bd_lane_prbs31.v
rtl/lane/bd_lane_bip.v
rtl/lane/bd_lane_stripe_map.v
rtl/lane/bd_lane_destripe_map.v
rtl/lane/bd_lane_tx_sched.v
rtl/lane/bd_lane_inject.v
rtl/lane/bd_lane_tx_stripe.v
rtl/lane/bd_lane_rx_align.v
rtl/lane/bd_lane_rx_track.v
rtl/lane/bd_lane_rx_lock.v
rtl/lane/bd_lane_rx_deskew.v
rtl/lane/bd_lane_rx_fifo.v
rtl/lane/bd_lane_rx_destripe.v
rtl/lane/bd_lane_prbs_check.v
rtl/lane/bd_lane.v
