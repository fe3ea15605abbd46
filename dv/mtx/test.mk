# MAC transmit unit test

BUILD ?= build
VERILATOR ?= verilator
MTX_SIM_FLAGS = --binary --timing --assert --x-initial unique --timescale 1ns/1ps $(COVERAGE_FLAGS) \
	-Irtl/include -O2 -j 2 -MAKEFLAGS OPT_FAST=-O1

.PHONY: test-mtx test-mtx-nack_latency test-mtx-nack_rate

define mtx_build
	@mkdir -p $(BUILD)/mtx
	@echo "mtx: building testbench"
	$(VERILATOR) $(MTX_SIM_FLAGS) -f rtl/mtx/mtx.f dv/mtx/bd_mtx_checker.sv dv/mtx/tb_mtx.sv \
		--top-module tb_mtx -Mdir $(BUILD)/mtx/obj -o simv > $(BUILD)/mtx/build.log
endef

test-mtx:
	$(mtx_build)
	@$(call cov_wrap,$(BUILD)/mtx/obj/simv,mtx)
	@echo "mtx: running cases"
	python3 -B dv/mtx/run_mtx.py $(BUILD)/mtx/obj/simv $(BUILD)/mtx

# Full rate with the eight slot beats of a NACK every 234 cycles, against the same run without them
test-mtx-nack_latency:
	$(mtx_build)
	@echo "mtx: running the NACK slot latency cases"
	python3 -B dv/mtx/run_mtx.py $(BUILD)/mtx/obj/simv $(BUILD)/mtx nack_latency nack_latency_mixed

# The MAC rate with the eight slot beats of a NACK every 604 cycles
test-mtx-nack_rate:
	$(mtx_build)
	@echo "mtx: running the NACK slot rate cases"
	python3 -B dv/mtx/run_mtx.py $(BUILD)/mtx/obj/simv $(BUILD)/mtx nack_rate nack_rate_mixed
