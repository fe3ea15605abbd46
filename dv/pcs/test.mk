# PCS unit test

BUILD ?= build
PCS_BUILD := $(abspath $(BUILD))/pcs
PCS_FLAGS := --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-Irtl/include -Idv/pcs --top-module tb_pcs -j 0 -CFLAGS -O0 --Mdir $(PCS_BUILD)

.PHONY: test-pcs
test-pcs:
	@mkdir -p $(PCS_BUILD)
	verilator $(PCS_FLAGS) -f rtl/pcs/pcs.f dv/pcs/bd_pcs_checker.sv dv/pcs/tb_pcs.sv
	$(PCS_BUILD)/Vtb_pcs +verilator+rand+reset+2 +verilator+seed+7
