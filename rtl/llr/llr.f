rtl/common/bd_ram_model.v
rtl/common/bd_ram_1p.v
rtl/common/bd_ram_1r1w.v
rtl/llr/bd_llr_cnt.v
rtl/llr/bd_llr_txq.v
rtl/llr/bd_llr_take.v
rtl/llr/bd_llr_tx.v
rtl/llr/bd_llr_rx.v
rtl/llr/bd_llr_sess.v
rtl/llr/bd_llr_msg.v
rtl/llr/bd_llr.v
