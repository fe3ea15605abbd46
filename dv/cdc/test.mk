# Clock crossing unit test

BUILD ?= build
CDC_BUILD := $(abspath $(BUILD))/cdc
CDC_FLAGS = --binary --timing --assert --x-initial unique $(COVERAGE_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	-Irtl/include -Idv/cdc --top-module tb_cdc -j $(JOBS) -MAKEFLAGS OPT_FAST=-O1 --timescale 1ps/1fs --Mdir $(CDC_BUILD)

.PHONY: test-cdc
test-cdc:
	@mkdir -p $(CDC_BUILD)
	verilator $(CDC_FLAGS) rtl/common/bd_sync_bit.v rtl/common/bd_sync_reset.v -f rtl/cdc/cdc.f dv/cdc/bd_cdc_checker.sv dv/cdc/tb_cdc.sv
	@$(call cov_wrap,$(CDC_BUILD)/Vtb_cdc,cdc)
	@echo '$(CDC_BUILD)/Vtb_cdc +verilator+rand+reset+2 +verilator+seed+11'
	@{ $(CDC_BUILD)/Vtb_cdc +verilator+rand+reset+2 +verilator+seed+11; echo $$? > $(CDC_BUILD)/run.status; } 2>&1 | tee $(CDC_BUILD)/run.log; \
	status=$$(cat $(CDC_BUILD)/run.status); \
	if [ $$status -ne 0 ] && ! grep -qE '^[0-9]+ passed, [0-9]+ failed' $(CDC_BUILD)/run.log; then \
	  echo "FAIL test-cdc: simulation stopped with status $$status before its summary"; \
	  echo '0 passed, 1 failed'; \
	fi; \
	exit $$status
