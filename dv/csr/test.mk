# Register block unit test

CSR_BUILD = $(BUILD)/csr
CSR_SEEDS ?= 1 2 3
CSR_VFLAGS = --binary --timing --assert --x-initial unique $(COVERAGE_FLAGS) --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	-Irtl/include -j 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-csr

test-csr:
	@mkdir -p $(CSR_BUILD)
	@echo "test-csr: building the register block testbench"
	verilator $(CSR_VFLAGS) -f rtl/csr/csr.f dv/csr/bd_csr_checker.sv dv/csr/bind_csr.sv dv/csr/tb_csr.sv \
	  dv/csr/csr_header.c -CFLAGS -I$(abspath sw) --top-module tb_csr --Mdir $(CSR_BUILD)/obj -o tb_csr \
	  > $(CSR_BUILD)/build.log 2>&1 || { cat $(CSR_BUILD)/build.log; exit 1; }
	@$(call cov_wrap,$(CSR_BUILD)/obj/tb_csr,csr)
	@echo "test-csr: building the client bus tap testbench"
	verilator $(CSR_VFLAGS) rtl/csr/bd_csr_tap.v dv/csr/bd_csr_tap_checker.sv dv/csr/bind_csr_tap.sv \
	  dv/csr/tb_csr_tap.sv --top-module tb_csr_tap \
	  --Mdir $(CSR_BUILD)/tap -o tb_csr_tap > $(CSR_BUILD)/tap_build.log 2>&1 \
	  || { cat $(CSR_BUILD)/tap_build.log; exit 1; }
	@$(call cov_wrap,$(CSR_BUILD)/tap/tb_csr_tap,csr-tap)
	@pass=0; fail=0; \
	for seed in $(CSR_SEEDS); do \
	  echo "test-csr: register block, seed $$seed"; \
	  if $(CSR_BUILD)/obj/tb_csr +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed; \
	  then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	  echo "test-csr: client bus tap, seed $$seed"; \
	  if $(CSR_BUILD)/tap/tb_csr_tap +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed; \
	  then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "test-csr: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
