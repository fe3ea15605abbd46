# Key-equation solver unit test, at the port width and the layout width

FKES_OUT := $(BUILD)/fkes
FKES_SEED ?= 1
FKES_SYMS := 100 20
FKES_SOURCES := $(shell cat rtl/fkes/fkes.f) dv/fkes/bd_fkes_checker.sv dv/fkes/tb_fkes.sv

# Fixed latency from syndromes to result at each width, in cycles
FKES_LATENCY_100 := 16
FKES_LATENCY_20 := 16

.PHONY: test-fkes

test-fkes: $(foreach syms,$(FKES_SYMS),$(FKES_OUT)/obj$(syms)/Vtb_fkes)
	@echo "test-fkes: generating vectors (seed $(FKES_SEED))"
	python3 dv/fkes/fkes_vectors.py --seed $(FKES_SEED) --out $(FKES_OUT)/vectors.txt
	@pass=0; fail=0; \
	for syms in $(FKES_SYMS); do \
	  echo "test-fkes: SYMS=$$syms run from random initial state"; \
	  run="$(FKES_OUT)/obj$$syms/Vtb_fkes +verilator+rand+reset+2 +verilator+seed+$(FKES_SEED) +vectors=$(FKES_OUT)/vectors.txt"; \
	  echo "$$run"; \
	  $$run > $(FKES_OUT)/run$$syms.log 2>&1; \
	  status=$$?; cat $(FKES_OUT)/run$$syms.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(FKES_OUT)/run$$syms.log | tail -1); \
	  p=$$(echo "$$line" | awk '{print $$1+0}'); f=$$(echo "$$line" | awk '{print $$3+0}'); \
	  if [ -z "$$line" ]; then echo "FAIL test-fkes: SYMS=$$syms stopped with status $$status before its summary"; fi; \
	  if [ $$status -ne 0 ] && [ $$f -eq 0 ]; then f=1; fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	echo "test-fkes: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

$(FKES_OUT)/obj%/Vtb_fkes: $(FKES_SOURCES) rtl/include/bd_defs.vh rtl/include/bd_gf.vh rtl/include/bd_fkes.vh dv/fkes/test.mk
	@mkdir -p $(FKES_OUT)
	@echo "test-fkes: SYMS=$* building with Verilator"
	verilator --binary --timing --assert --x-initial unique -Wall $(COVERAGE_FLAGS) -Irtl/include \
	  --timescale 1ns/1ps --top-module tb_fkes -GSYMS=$* -GLATENCY=$(FKES_LATENCY_$*) \
	  -Mdir $(FKES_OUT)/obj$* --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 $(FKES_SOURCES)
	@$(call cov_wrap,$@,fkes-s$*)
