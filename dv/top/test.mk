# Top-level testbench

BUILD ?= build
TOP_OUT := $(BUILD)/top
TOP_JOBS ?= $(shell nproc)
TOP_OPT_FAST ?= -O1
TOP_SV := dv/top/bd_top_if.sv dv/top/bd_top_pkg.sv dv/top/bd_top_channel.sv dv/top/bd_top_observer.sv \
	dv/top/bd_top_bind.sv dv/top/bd_top_tb.sv
TOP_C := dv/model/bd_model.c dv/model/bd_rs.c dv/model/bd_obs.c
TOP_DEPS := $(TOP_SV) $(TOP_C) dv/top/bd_top_regs.svh dv/top/bd_top_tests.svh dv/top/bd_top.vlt \
	$(wildcard rtl/*.f rtl/*/*.f rtl/*.v rtl/*/*.v rtl/include/*.vh)

# Short marker periods, run in CI; the longest tests are listed first
TOP_TESTS ?= throughput_64@period=4,window=8000 bringup@ppm=200 ppm@ppm=-200 reset_core_b reset_rx_b \
	reset_core_a reset_rx_a fault uncorrectable prbs marker_max_skew inject tx_latency skew_over markers_15 \
	fcs_pair stuck_zero

# Product marker period of 8,192 codewords, about 90,000 cycles to lock, so not in CI
TOP_LONG_TESTS ?= throughput_64 throughput_jumbo throughput_mixed

# Tests that fail for a reason listed in dv/known_issues.txt, each with its own target
TOP_KNOWN_TESTS ?= rx_latency bypass_latency bypass_switch timestamps

# Every top-level target that CI runs
TOP_CI_TARGETS := test-top $(addprefix test-top-,$(TOP_KNOWN_TESTS))

TOP_RUN = python3 dv/scripts/bd_top_run.py --sim $(TOP_OUT)/Vbd_top_tb --jobs $(TOP_JOBS)

# Compile the C++ at -O1, which builds in less than half the time of -O2 and simulates as fast
# The testbench files are lint-clean under -Wall; RTL warnings are left to the lint target, so they do not stop this build
$(TOP_OUT)/Vbd_top_tb: $(TOP_DEPS)
	mkdir -p $(TOP_OUT)
	verilator --binary --timing --assert --x-initial unique --timescale 1ps/1fs -Wall -Wno-fatal -j $(TOP_JOBS) \
		--top-module bd_top_tb -Mdir $(TOP_OUT)/obj -o ../Vbd_top_tb \
		-Irtl/include -Idv/top dv/top/bd_top.vlt -f rtl/bd_port.f $(TOP_SV) $(abspath $(TOP_C)) \
		-CFLAGS "-I$(abspath dv/model)" -LDFLAGS "-lz -lpthread" \
		-MAKEFLAGS "OPT_FAST=$(TOP_OPT_FAST) OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Build once when several top-level targets start together
.PHONY: top-sim
top-sim:
	mkdir -p $(TOP_OUT)
	flock $(TOP_OUT)/build.lock $(MAKE) --no-print-directory $(TOP_OUT)/Vbd_top_tb

test-top: top-sim
	$(TOP_RUN) --target $@ --out $(TOP_OUT)/$@ $(if $(TEST),$(TEST),$(TOP_TESTS))

test-top-long: top-sim
	$(TOP_RUN) --target $@ --out $(TOP_OUT)/$@ $(if $(TEST),$(TEST),$(TOP_LONG_TESTS))

$(addprefix test-top-,$(TOP_KNOWN_TESTS)): test-top-%: top-sim
	$(TOP_RUN) --target $@ --out $(TOP_OUT)/$@ $*

.PHONY: test-top test-top-long $(addprefix test-top-,$(TOP_KNOWN_TESTS))
