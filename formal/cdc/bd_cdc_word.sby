[tasks]
word_w2r3 r23
word_w3r2 r32
word_w3r4 r34
word_w4r3 r43
word_reach r34

[options]
~word_reach: mode bmc
word_reach: mode cover
depth 100
multiclock on

[engines]
~word_reach: abc bmc3
word_reach: smtbmc yices

[script]
read_verilog -formal -sv bd_sync_late.sv
read_verilog bd_cdc_cfg.v
read_verilog -formal -sv bd_cdc_word_formal.sv
r23: chparam -set SRC_HALF 2 -set DST_HALF 3 bd_cdc_word_formal
r32: chparam -set SRC_HALF 3 -set DST_HALF 2 bd_cdc_word_formal
r34: chparam -set SRC_HALF 3 -set DST_HALF 4 bd_cdc_word_formal
r43: chparam -set SRC_HALF 4 -set DST_HALF 3 bd_cdc_word_formal
prep -top bd_cdc_word_formal

[files]
formal/cdc/bd_sync_late.sv
rtl/include/bd_cdc.vh
rtl/cdc/bd_cdc_cfg.v
formal/cdc/bd_cdc_word_formal.sv
