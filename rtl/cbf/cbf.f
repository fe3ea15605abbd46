rtl/cbf/bd_cbf_tx_msg.v
rtl/cbf/bd_cbf_tx_out.v
rtl/cbf/bd_cbf_tx.v
rtl/cbf/bd_cbf_rx.v
rtl/cbf/bd_cbf.v
