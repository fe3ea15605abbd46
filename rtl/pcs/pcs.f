rtl/pcs/bd_pcs_key.v
rtl/pcs/bd_pcs_enc.v
rtl/pcs/bd_pcs_dec.v
rtl/pcs/bd_pcs_tx.v
rtl/pcs/bd_pcs_rx.v
rtl/pcs/bd_pcs_snoop_pick.v
rtl/pcs/bd_pcs_snoop.v
rtl/pcs/bd_pcs.v
