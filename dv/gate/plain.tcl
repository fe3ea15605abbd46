# Netlist to plain gates
yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the cell functions, and the RAM macros as black boxes
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                   SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty -ignore_miss_func $lib_dir/asap7sc7p5t_$group
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_128x64 fakeram7_256x256} {
  read_liberty -lib $lib_dir/$macro.lib
}

# Read the netlist
read_verilog $::env(GATE_IN)
hierarchy -top $::env(GATE_TOP)

# Keep the net that the retry tests read inside the port
setattr -set keep 1 w:bd_cdc_uncorr

# Flatten the cells into the unit, and leave other units as instances
flatten
opt_clean -purge

# Fold the cell functions back into few gates, because each cell became several
abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX
opt_clean -purge
stat
write_verilog -noattr -selected $::env(GATE_OUT)
