rtl/cbf/bd_cbf.v
