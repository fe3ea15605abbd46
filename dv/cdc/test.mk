# Clock crossing unit test

BUILD ?= build
CDC_BUILD := $(abspath $(BUILD))/cdc
CDC_FLAGS := --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-Irtl/include -Idv/cdc --top-module tb_cdc -j 0 --timescale 1ps/1fs --Mdir $(CDC_BUILD)

.PHONY: test-cdc
test-cdc:
	@mkdir -p $(CDC_BUILD)
	verilator $(CDC_FLAGS) rtl/common/bd_sync_bit.v -f rtl/cdc/cdc.f dv/cdc/bd_cdc_checker.sv dv/cdc/tb_cdc.sv
	$(CDC_BUILD)/Vtb_cdc +verilator+rand+reset+2 +verilator+seed+11
