rtl/csr/bd_csr_time.v
rtl/csr/bd_csr_stat.v
rtl/csr/bd_csr_tap.v
rtl/csr/bd_csr_irq.v
rtl/csr/bd_csr_apb.v
rtl/csr/bd_csr_ctrl.v
rtl/csr/bd_csr_counters.v
rtl/csr/bd_csr.v
