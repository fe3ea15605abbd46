# Retry unit test

LLR_OUT := $(BUILD)/llr
LLR_SEED ?= 3
LLR_CASES := basic lossy wrap wrap_full window m8 nack2 timeout init reset_tx reset_rx first_cycle_start m2 \
	m1 m3 m4 m5 m6 m7 m9 r3 r5 r6 nack_lost deadline refresh_busy retry_off rand1 rand2 rand3 rand4
LLR_CASES += short_error_frames short_mix short_flood start_ack start_ack_lossy
LLR_CASES += drop_offers nack_buffer_full ack_several init_behind_start
LLR_CASES += rx_reset_short rx_reset_short_retry retry_off_abort
LLR_CHECKER := $(wildcard dv/llr/bd_llr_checker.sv dv/llr/bind_llr.sv)
LLR_SOURCES := $(shell cat rtl/llr/llr.f 2>/dev/null) $(LLR_CHECKER) dv/llr/tb_llr.sv
LLR_DEPS := $(LLR_SOURCES) dv/llr/bd_llr_model.svh dv/llr/tb_llr_tests.svh dv/llr/test.mk \
	$(wildcard rtl/include/*.vh)

.PHONY: test-llr $(addprefix test-llr-,$(LLR_CASES)) test-llr-link_fall_queue test-llr-mode_change

$(LLR_OUT)/obj/Vtb_llr: $(LLR_DEPS) dv/llr/bd_llr_cover.sv
	@mkdir -p $(LLR_OUT)
	@echo "test-llr: building with Verilator"
	verilator --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_FLAGS) \
	  -Irtl/include -Idv/llr --timescale 1ns/1ps --top-module tb_llr -Mdir $(LLR_OUT)/obj \
	  --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 $(LLR_SOURCES) dv/llr/bd_llr_cover.sv > $(LLR_OUT)/build.log 2>&1 || \
	  { tail -40 $(LLR_OUT)/build.log; echo "FAIL test-llr: build failed"; echo '0 passed, 1 failed'; exit 1; }
	@$(call cov_wrap,$@,llr)

# Each case runs from random initial state on its own fixed seed
$(addprefix test-llr-,$(LLR_CASES)): test-llr-%: $(LLR_OUT)/obj/Vtb_llr
	@seed=$$(echo $* | sed -n 's/^rand//p'); [ -n "$$seed" ] || seed=$(LLR_SEED); \
	echo "test-llr-$*: $(LLR_OUT)/obj/Vtb_llr +test=$* +verilator+rand+reset+2 +verilator+seed+$$seed"; \
	{ $(LLR_OUT)/obj/Vtb_llr +test=$* +verilator+rand+reset+2 +verilator+seed+$$seed 2>&1; \
	  echo $$? > $(LLR_OUT)/$*.status; } | tee $(LLR_OUT)/$*.log; \
	status=$$(cat $(LLR_OUT)/$*.status); \
	if [ $$status -ne 0 ] && ! grep -qE '^FAIL llr' $(LLR_OUT)/$*.log; then \
	  echo "FAIL llr $*: simulation stopped with status $$status before its summary"; \
	fi; \
	exit $$status

# The link flag of each beat and the ready after a link fall, from the client bus
# through a model of the credit unit output register to the MAC
LLR_LINK_SOURCES := $(shell cat rtl/llr/llr.f 2>/dev/null) dv/llr/tb_llr_link.sv

$(LLR_OUT)/link/Vtb_llr_link: $(LLR_LINK_SOURCES) dv/llr/test.mk $(wildcard rtl/include/*.vh)
	@mkdir -p $(LLR_OUT)/link
	@echo "test-llr-link_fall_queue: building with Verilator"
	verilator --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  -Irtl/include --timescale 1ns/1ps --top-module tb_llr_link -Mdir $(LLR_OUT)/link/obj \
	  -o ../Vtb_llr_link --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 $(LLR_LINK_SOURCES) \
	  > $(LLR_OUT)/link/build.log 2>&1 || \
	  { tail -40 $(LLR_OUT)/link/build.log; echo "FAIL test-llr-link_fall_queue: build failed"; exit 1; }

test-llr-link_fall_queue: $(LLR_OUT)/link/Vtb_llr_link
	@echo "test-llr-link_fall_queue: $< +verilator+seed+$(LLR_SEED)"
	@$< +verilator+rand+reset+2 +verilator+seed+$(LLR_SEED) > $(LLR_OUT)/link/run.log 2>&1; \
	status=$$?; cat $(LLR_OUT)/link/run.log; \
	grep -q '^PASS llr link_fall_queue' $(LLR_OUT)/link/run.log && [ $$status -eq 0 ]

# A failing case listed in the known issues is reported and not counted
test-llr: $(LLR_OUT)/obj/Vtb_llr $(LLR_OUT)/link/Vtb_llr_link $(LLR_OUT)/mode/Vtb_llr_mode
	@pass=0; fail=0; known=0; \
	for c in $(LLR_CASES) link_fall_queue mode_change; do \
	  if $(MAKE) --no-print-directory test-llr-$$c > $(LLR_OUT)/$$c.out 2>&1; then pass=$$((pass+1)); \
	  elif grep -q "^test-llr-$$c " dv/known_issues.txt; then known=$$((known+1)); \
	    echo "KNOWN test-llr-$$c: $$(grep "^test-llr-$$c " dv/known_issues.txt | cut -d' ' -f2-)"; \
	  else fail=$$((fail+1)); fi; \
	  grep -hE '^(PASS|FAIL|MEASURED)' $(LLR_OUT)/$$c.out; \
	done; \
	echo "test-llr: $$known known issues"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Frames held in the MAC when CTRL.RETRY_EN changes while the link is down, through the retry
# unit and the MAC to the line words
LLR_MODE_SOURCES := $(shell cat rtl/llr/llr.f rtl/mtx/mtx.f 2>/dev/null | sort -u) dv/mtx/bd_mtx_checker.sv \
	dv/llr/tb_llr_mode.sv

$(LLR_OUT)/mode/Vtb_llr_mode: $(LLR_MODE_SOURCES) dv/llr/test.mk $(wildcard rtl/include/*.vh)
	@mkdir -p $(LLR_OUT)/mode
	@echo "test-llr-mode_change: building with Verilator"
	verilator --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_FLAGS) \
	  -Irtl/include --timescale 1ns/1ps --top-module tb_llr_mode -Mdir $(LLR_OUT)/mode/obj \
	  -o ../Vtb_llr_mode --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 $(LLR_MODE_SOURCES) \
	  > $(LLR_OUT)/mode/build.log 2>&1 || \
	  { tail -40 $(LLR_OUT)/mode/build.log; echo "FAIL test-llr-mode_change: build failed"; exit 1; }
	@$(call cov_wrap,$@,llr-mode)

test-llr-mode_change: $(LLR_OUT)/mode/Vtb_llr_mode
	@echo "test-llr-mode_change: $< +verilator+seed+$(LLR_SEED)"
	@$< +verilator+rand+reset+2 +verilator+seed+$(LLR_SEED) > $(LLR_OUT)/mode/run.log 2>&1; \
	status=$$?; cat $(LLR_OUT)/mode/run.log; \
	grep -q '^PASS llr mode_change' $(LLR_OUT)/mode/run.log && [ $$status -eq 0 ]
