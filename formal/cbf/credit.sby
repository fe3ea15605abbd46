[tasks]
gate
balance
cover

[options]
gate: mode prove
gate: depth 3
balance: mode bmc
balance: depth 7
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
gate: read_slang -I include --top bd_cbf_tx_props bd_cbf_tx_msg.v bd_cbf_tx_out.v bd_cbf_tx.v bd_cbf_tx_props.sv
balance: read_slang -DBD_CBF_PROOF_BALANCE -I include --top bd_cbf_tx_props bd_cbf_tx_msg.v bd_cbf_tx_out.v bd_cbf_tx.v bd_cbf_tx_props.sv
cover: read_slang -I include --top bd_cbf_tx_props bd_cbf_tx_msg.v bd_cbf_tx_out.v bd_cbf_tx.v bd_cbf_tx_props.sv
prep -top bd_cbf_tx_props

[files]
../../rtl/cbf/bd_cbf_tx_msg.v
../../rtl/cbf/bd_cbf_tx_out.v
../../rtl/cbf/bd_cbf_tx.v
bd_cbf_tx_props.sv
include/bd_defs.vh ../../rtl/include/bd_defs.vh
include/bd_cbf.vh ../../rtl/include/bd_cbf.vh
