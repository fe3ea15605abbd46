# PCS unit test

BUILD ?= build
PCS_BUILD := $(abspath $(BUILD))/pcs
PCS_FLAGS = --binary --timing --assert --x-initial unique $(COVERAGE_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	-Irtl/include -Idv/pcs --top-module tb_pcs -j 2 -CFLAGS -O0 --Mdir $(PCS_BUILD)

.PHONY: test-pcs
test-pcs:
	@mkdir -p $(PCS_BUILD)
	verilator $(PCS_FLAGS) -f rtl/pcs/pcs.f dv/pcs/bd_pcs_checker.sv dv/pcs/tb_pcs.sv
	@$(call cov_wrap,$(PCS_BUILD)/Vtb_pcs,pcs)
	@echo '$(PCS_BUILD)/Vtb_pcs +verilator+rand+reset+2 +verilator+seed+7'
	@{ $(PCS_BUILD)/Vtb_pcs +verilator+rand+reset+2 +verilator+seed+7; echo $$? > $(PCS_BUILD)/run.status; } 2>&1 | tee $(PCS_BUILD)/run.log; \
	status=$$(cat $(PCS_BUILD)/run.status); \
	if [ $$status -ne 0 ] && ! grep -qE '^[0-9]+ passed, [0-9]+ failed' $(PCS_BUILD)/run.log; then \
	  echo "FAIL test-pcs: simulation stopped with status $$status before its summary"; \
	  echo '0 passed, 1 failed'; \
	fi; \
	exit $$status
