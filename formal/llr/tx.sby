[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DBD_LLR_PROOF_SIZE -I include --top bd_llr_tx_props bd_ram_model.v bd_ram_1r1w.v free_ram_1p.v bd_llr_cnt.v bd_llr_txq.v bd_llr_take.v bd_llr_tx.v bd_llr_sess.v bd_llr_tx_props.sv
prep -top bd_llr_tx_props
setundef -undriven -anyseq

[files]
../../rtl/common/bd_ram_model.v
../../rtl/common/bd_ram_1r1w.v
free_ram_1p.v
../../rtl/llr/bd_llr_cnt.v
../../rtl/llr/bd_llr_txq.v
../../rtl/llr/bd_llr_take.v
../../rtl/llr/bd_llr_tx.v
../../rtl/llr/bd_llr_sess.v
bd_llr_tx_props.sv
include/bd_defs.vh ../../rtl/include/bd_defs.vh
include/bd_llr.vh ../../rtl/include/bd_llr.vh
