[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top bd_llr_rx_props bd_llr_sess.v bd_llr_rx.v bd_llr_rx_props.sv
prep -top bd_llr_rx_props

[files]
../../rtl/llr/bd_llr_sess.v
../../rtl/llr/bd_llr_rx.v
bd_llr_rx_props.sv
include/bd_defs.vh ../../rtl/include/bd_defs.vh
include/bd_llr.vh ../../rtl/include/bd_llr.vh
