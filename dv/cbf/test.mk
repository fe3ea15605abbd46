# Credit flow control unit tests

CBF_OUT := $(BUILD)/cbf
CBF_BIN := $(CBF_OUT)/obj/tb_cbf
CBF_TB := dv/cbf/cbf_ref.sv dv/cbf/tb_cbf.sv
CBF_CHECKER := $(wildcard dv/cbf/bd_cbf_checker.sv dv/cbf/bind_cbf.sv)

# Runs as test:seed; known failures run only under their own targets
CBF_RUNS := obey:1 obey:2 obeylate:1 disobey:1 disobey:2 charge:1 badcharge:1 gated:1 lost:1 rxcount:1 \
	reset:1 reset:2 drop:1 droplate:1 nocredit:1 creditset:1 wrap:1 turn:1 lowmany:1 lowmany:2 lone:1 \
	restart:1 lowbuf:1 dropbeat:1 dropkeep:1
CBF_KNOWN_TESTS :=
CBF_PASSING := $(filter-out $(addsuffix :%,$(CBF_KNOWN_TESTS)),$(CBF_RUNS))

.PHONY: test-cbf

$(CBF_BIN): $(wildcard rtl/cbf/*.v rtl/cbf/cbf.f) rtl/include/bd_cbf.vh rtl/include/bd_defs.vh \
		$(CBF_CHECKER) $(CBF_TB) dv/cbf/test.mk
	@mkdir -p $(CBF_OUT)
	@echo "test-cbf: building with Verilator"
	verilator --binary --timing --assert --x-initial unique --timescale 1ns/1ps $(COVERAGE_FLAGS) \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl/include -f rtl/cbf/cbf.f $(CBF_CHECKER) $(CBF_TB) \
	  --top-module tb_cbf --Mdir $(CBF_OUT)/obj -o tb_cbf -j 2 \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" > $(CBF_OUT)/build.log 2>&1 \
	  || { tail -40 $(CBF_OUT)/build.log; exit 1; }
	@$(call cov_wrap,$(CBF_BIN),cbf)

# Run each test:seed of $(1) from random initial state and count the results
cbf_run = pass=0; fail=0; \
	for run in $(1); do \
	  test=$${run%%:*}; seed=$${run\#\#*:}; log=$(CBF_OUT)/$$test-$$seed.log; \
	  echo "test-cbf: $$test seed $$seed"; \
	  { $(CBF_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$test +seed=$$seed; \
	    echo $$? > $$log.status; } 2>&1 | tee $$log; \
	  if [ "$$(cat $$log.status)" = 0 ] && grep -q "^PASS $$test seed $$seed" $$log; \
	  then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); grep -q "^FAIL" $$log || echo "FAIL $$test seed $$seed: stopped before its result"; fi; \
	done; \
	echo "test-cbf: $$pass passed, $$fail failed"; \
	test $$fail -eq 0 && test $$pass -gt 0

test-cbf: $(CBF_BIN)
	@$(call cbf_run,$(CBF_PASSING))

test-cbf-%: $(CBF_BIN)
	@$(call cbf_run,$(filter $*:%,$(CBF_RUNS)))
