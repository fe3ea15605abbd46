[tasks]
w2r3 wrapper r23
w3r2 wrapper r32
w3r4 wrapper r34
w4r3 wrapper r43
late_w2r3 late r23
late_w3r2 late r32
late_w3r4 late r34
late_w4r3 late r43
reach late r43

[options]
~reach: mode bmc
reach: mode cover
depth 100
multiclock on

[engines]
~reach: abc bmc3
reach: smtbmc yices

[script]
wrapper: read_verilog bd_sync_bit.v bd_sync_reset.v
late: read_verilog -formal -sv bd_sync_late.sv
read_verilog bd_cdc_link.v bd_cdc_ptr.v
read_verilog -formal -sv bd_cdc_cross_formal.sv
r23: chparam -set WR_HALF 2 -set RD_HALF 3 bd_cdc_cross_formal
r32: chparam -set WR_HALF 3 -set RD_HALF 2 bd_cdc_cross_formal
r34: chparam -set WR_HALF 3 -set RD_HALF 4 bd_cdc_cross_formal
r43: chparam -set WR_HALF 4 -set RD_HALF 3 bd_cdc_cross_formal
prep -top bd_cdc_cross_formal

[files]
rtl/common/bd_sync_bit.v
rtl/common/bd_sync_reset.v
formal/cdc/bd_sync_late.sv
rtl/cdc/bd_cdc_link.v
rtl/cdc/bd_cdc_ptr.v
formal/cdc/bd_cdc_cross_formal.sv
