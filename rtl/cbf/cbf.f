rtl/cbf/bd_cbf_tx.v
rtl/cbf/bd_cbf_rx.v
rtl/cbf/bd_cbf.v
