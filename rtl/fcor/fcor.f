rtl/fcor/bd_fcor_flagq.v
rtl/fcor/bd_fcor_mode.v
rtl/fcor/bd_fcor_seq.v
rtl/fcor/bd_fcor_chien.v
rtl/fcor/bd_fcor_forney.v
rtl/fcor/bd_fcor_value.v
rtl/fcor/bd_fcor_bank.v
rtl/fcor/bd_fcor_store.v
rtl/fcor/bd_fcor_asm.v
rtl/fcor/bd_fcor_cut.v
rtl/fcor/bd_fcor_mk.v
rtl/fcor/bd_fcor_deg.v
rtl/fcor/bd_fcor.v
