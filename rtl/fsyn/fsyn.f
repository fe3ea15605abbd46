rtl/common/bd_ram_model.v
rtl/common/bd_ram_1r1w.v
rtl/fsyn/bd_fsyn_syn.v
rtl/fsyn/bd_fsyn.v
