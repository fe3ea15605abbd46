# Syndrome unit tests, run from the repository root

BUILD ?= build
FSYN_OUT := $(BUILD)/fsyn
FSYN_SYMS := 100 20
FSYN_RTL := $(shell cat rtl/fsyn/fsyn.f)
FSYN_DV := dv/fsyn/bd_fsyn_checker.sv dv/fsyn/bind_fsyn.sv dv/fsyn/tb_fsyn.sv
# The testbench runs for a few hundred cycles, so the C++ is built without optimization
FSYN_VERILATOR = verilator --binary --timing --assert --x-initial unique $(COVERAGE_FLAGS) -Irtl/include -j 2 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-fsyn
test-fsyn:
	@command -v verilator >/dev/null || { echo "test-fsyn: verilator not found"; exit 1; }
	@python3 -c "import reedsolo" || { echo "test-fsyn: python3 reedsolo not found"; exit 1; }
	@mkdir -p $(FSYN_OUT)
	@pass=0; fail=0; \
	for syms in $(FSYN_SYMS); do \
	  echo "test-fsyn: SYMS=$$syms generate"; \
	  python3 dv/fsyn/gen_fsyn.py --out $(FSYN_OUT)/s$$syms --syms $$syms --seed $$syms || exit 1; \
	  echo "test-fsyn: SYMS=$$syms build"; \
	  $(FSYN_VERILATOR) $(FSYN_RTL) $(FSYN_DV) --top-module tb_fsyn -GSYMS=$$syms \
	    -Mdir $(FSYN_OUT)/obj$$syms -o tb > $(FSYN_OUT)/build$$syms.log 2>&1 \
	    || { tail -30 $(FSYN_OUT)/build$$syms.log; exit 1; }; \
	  $(if $(value cov_wrap),$(call cov_wrap,$(FSYN_OUT)/obj$$syms/tb,fsyn-s$$syms);) \
	  echo "test-fsyn: SYMS=$$syms run"; \
	  $(FSYN_OUT)/obj$$syms/tb +verilator+rand+reset+2 +dir=$(FSYN_OUT)/s$$syms > $(FSYN_OUT)/run$$syms.log 2>&1; \
	  status=$$?; cat $(FSYN_OUT)/run$$syms.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(FSYN_OUT)/run$$syms.log | tail -1); \
	  p=$$(echo "$$line" | awk '{print $$1+0}'); f=$$(echo "$$line" | awk '{print $$3+0}'); \
	  if [ $$status -ne 0 ] && [ $$f -eq 0 ]; then f=1; fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	echo "test-fsyn: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
