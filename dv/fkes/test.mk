# Key-equation solver unit test

FKES_OUT := $(BUILD)/fkes
FKES_SEED ?= 1
FKES_SOURCES := $(shell cat rtl/fkes/fkes.f) dv/fkes/bd_fkes_checker.sv dv/fkes/tb_fkes.sv

.PHONY: test-fkes

test-fkes: $(FKES_OUT)/obj/Vtb_fkes
	@echo "test-fkes: generating vectors (seed $(FKES_SEED))"
	python3 dv/fkes/fkes_vectors.py --seed $(FKES_SEED) --out $(FKES_OUT)/vectors.txt
	@echo "test-fkes: running from random initial state"
	@echo '$(FKES_OUT)/obj/Vtb_fkes +verilator+rand+reset+2 +verilator+seed+$(FKES_SEED) +vectors=$(FKES_OUT)/vectors.txt'
	@{ $(FKES_OUT)/obj/Vtb_fkes +verilator+rand+reset+2 +verilator+seed+$(FKES_SEED) +vectors=$(FKES_OUT)/vectors.txt; echo $$? > $(FKES_OUT)/run.status; } 2>&1 | tee $(FKES_OUT)/run.log; \
	status=$$(cat $(FKES_OUT)/run.status); \
	if [ $$status -ne 0 ] && ! grep -qE '^[0-9]+ passed, [0-9]+ failed' $(FKES_OUT)/run.log; then \
	  echo "FAIL test-fkes: simulation stopped with status $$status before its summary"; \
	  echo '0 passed, 1 failed'; \
	fi; \
	exit $$status

$(FKES_OUT)/obj/Vtb_fkes: $(FKES_SOURCES) rtl/include/bd_defs.vh rtl/include/bd_gf.vh rtl/include/bd_fkes.vh dv/fkes/test.mk
	@mkdir -p $(FKES_OUT)
	@echo "test-fkes: building with Verilator"
	verilator --binary --timing --assert --x-initial unique -Wall $(COVERAGE_FLAGS) -Irtl/include \
	  --timescale 1ns/1ps --top-module tb_fkes -Mdir $(FKES_OUT)/obj --build-jobs 2 \
	  -MAKEFLAGS OPT_FAST=-O1 $(FKES_SOURCES)
	@$(call cov_wrap,$@,fkes)
