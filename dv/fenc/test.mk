# Encoder unit tests, run from the repository root

BUILD ?= build
FENC_OUT := $(BUILD)/fenc
FENC_SYMS := 100 20
FENC_RTL := $(shell cat rtl/fenc/fenc.f)
FENC_DV := dv/fenc/bd_fenc_checker.sv dv/fenc/bind_fenc.sv dv/fenc/tb_fenc.sv
# The testbench runs for a few hundred cycles, so the C++ is built without optimization
FENC_VERILATOR = verilator --binary --timing --assert --x-initial unique $(COVERAGE_FLAGS) -Irtl/include -j 2 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-fenc
test-fenc:
	@command -v verilator >/dev/null || { echo "test-fenc: verilator not found"; exit 1; }
	@python3 -c "import reedsolo" || { echo "test-fenc: python3 reedsolo not found"; exit 1; }
	@mkdir -p $(FENC_OUT)
	@pass=0; fail=0; \
	for syms in $(FENC_SYMS); do \
	  echo "test-fenc: SYMS=$$syms generate"; \
	  python3 dv/fenc/gen_fenc.py --out $(FENC_OUT)/s$$syms --seed $$syms || exit 1; \
	  echo "test-fenc: SYMS=$$syms build"; \
	  $(FENC_VERILATOR) $(FENC_RTL) $(FENC_DV) --top-module tb_fenc -GSYMS=$$syms \
	    -Mdir $(FENC_OUT)/obj$$syms -o tb > $(FENC_OUT)/build$$syms.log 2>&1 \
	    || { tail -30 $(FENC_OUT)/build$$syms.log; exit 1; }; \
	  $(if $(value cov_wrap),$(call cov_wrap,$(FENC_OUT)/obj$$syms/tb,fenc-s$$syms);) \
	  echo "test-fenc: SYMS=$$syms run"; \
	  $(FENC_OUT)/obj$$syms/tb +verilator+rand+reset+2 +dir=$(FENC_OUT)/s$$syms > $(FENC_OUT)/run$$syms.log 2>&1; \
	  status=$$?; cat $(FENC_OUT)/run$$syms.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(FENC_OUT)/run$$syms.log | tail -1); \
	  p=$$(echo "$$line" | awk '{print $$1+0}'); f=$$(echo "$$line" | awk '{print $$3+0}'); \
	  if [ $$status -ne 0 ] && [ $$f -eq 0 ]; then f=1; fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	echo "test-fenc: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
