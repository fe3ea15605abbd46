[tasks]
w2r3
w3r2
w3r4
w4r3

[options]
mode bmc
depth 72
multiclock on

[engines]
smtbmc yices

[script]
read_verilog bd_sync_bit.v bd_cdc_ptr.v
read_verilog -formal -sv bd_cdc_ptr_formal.sv
w2r3: chparam -set WR_HALF 2 -set RD_HALF 3 bd_cdc_ptr_formal
w3r2: chparam -set WR_HALF 3 -set RD_HALF 2 bd_cdc_ptr_formal
w3r4: chparam -set WR_HALF 3 -set RD_HALF 4 bd_cdc_ptr_formal
w4r3: chparam -set WR_HALF 4 -set RD_HALF 3 bd_cdc_ptr_formal
prep -top bd_cdc_ptr_formal
async2sync

[files]
rtl/common/bd_sync_bit.v
rtl/cdc/bd_cdc_ptr.v
formal/cdc/bd_cdc_ptr_formal.sv
