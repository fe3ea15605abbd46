[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I include --top bd_lane_lock_props bd_lane_bip.v bd_lane_rx_track.v bd_lane_rx_lock.v bd_lane_lock_props.sv
prep -top bd_lane_lock_props
cutpoint bd_lane_lock_props/w:u_lock.remain
cutpoint bd_lane_lock_props/w:u_lock.found
cutpoint bd_lane_lock_props/w:u_lock.found_off
cutpoint bd_lane_lock_props/w:u_lock.found_lane

[files]
../../rtl/lane/bd_lane_bip.v
../../rtl/lane/bd_lane_rx_track.v
../../rtl/lane/bd_lane_rx_lock.v
bd_lane_lock_props.sv
include/bd_defs.vh ../../rtl/include/bd_defs.vh
include/bd_lane.vh ../../rtl/include/bd_lane.vh
