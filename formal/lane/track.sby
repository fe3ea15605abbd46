[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I include --top bd_lane_track_props bd_lane_rx_track.v bd_lane_track_props.sv
prep -top bd_lane_track_props

[files]
../../rtl/lane/bd_lane_rx_track.v
bd_lane_track_props.sv
include/bd_defs.vh ../../rtl/include/bd_defs.vh
include/bd_lane.vh ../../rtl/include/bd_lane.vh
