rtl/fenc/bd_fenc_par.v
rtl/fenc/bd_fenc_par_step.v
rtl/fenc/bd_fenc_window.v
rtl/fenc/bd_fenc_insert.v
rtl/fenc/bd_fenc.v
