rtl/fenc/bd_fenc_par.v
rtl/fenc/bd_fenc_par_step.v
rtl/fenc/bd_fenc_gearbox.v
rtl/fenc/bd_fenc.v
