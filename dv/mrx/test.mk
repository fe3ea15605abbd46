# MAC receive unit test

BUILD ?= build
VERILATOR ?= verilator
MRX_SIM_FLAGS = --binary --timing --assert --x-initial unique --timescale 1ns/1ps $(COVERAGE_FLAGS) \
	-Irtl/include -O2 -j $(JOBS) -MAKEFLAGS OPT_FAST=-O1
MRX_RTL := $(shell cat rtl/mtx/mtx.f) $(filter-out $(shell cat rtl/mtx/mtx.f),$(shell cat rtl/mrx/mrx.f))

# The reset case has its own target, listed in dv/known_issues.txt
MRX_CASES := directed twofcs poison loop loopfull burst burstpoison oversize dense

MRX_SIM := $(BUILD)/mrx/obj/simv
MRX_DEPS := $(MRX_RTL) dv/mtx/bd_mtx_checker.sv dv/mrx/bd_mrx_checker.sv dv/mrx/tb_mrx.sv $(wildcard rtl/include/*.vh)

.PHONY: test-mrx test-mrx-reset mrx-sim
$(MRX_SIM): $(MRX_DEPS)
	@mkdir -p $(BUILD)/mrx
	@echo "mrx: building testbench with mtx for loopback"
	$(VERILATOR) $(MRX_SIM_FLAGS) $(MRX_RTL) dv/mtx/bd_mtx_checker.sv dv/mrx/bd_mrx_checker.sv dv/mrx/tb_mrx.sv \
		--top-module tb_mrx -Mdir $(BUILD)/mrx/obj -o simv > $(BUILD)/mrx/build.log
	@$(call cov_wrap,$@,mrx)

# Build once when both targets start together
mrx-sim:
	@mkdir -p $(BUILD)/mrx
	flock $(BUILD)/mrx/build.lock $(MAKE) --no-print-directory $(MRX_SIM)

test-mrx: mrx-sim
	@echo "mrx: running cases"
	python3 -B dv/mrx/run_mrx.py $(MRX_SIM) $(BUILD)/mrx $(MRX_CASES)

test-mrx-reset: mrx-sim
	@echo "mrx: running the reset case"
	python3 -B dv/mrx/run_mrx.py $(MRX_SIM) $(BUILD)/mrx reset
