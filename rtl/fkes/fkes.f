rtl/fkes/bd_fkes_step.v
rtl/fkes/bd_fkes_engine.v
rtl/fkes/bd_fkes_finish.v
rtl/fkes/bd_fkes.v
