# Top-level testbench

BUILD ?= build
TOP_OUT := $(BUILD)/top
TOP_JOBS ?= $(shell nproc)
TOP_OPT_FAST ?= -O1
TOP_SV := dv/top/bd_top_if.sv dv/top/bd_top_pkg.sv dv/top/bd_top_channel.sv dv/top/bd_top_observer.sv \
	dv/top/bd_top_bind.sv dv/top/bd_top_tb.sv
TOP_COVER := dv/top/bd_top_cover.sv dv/fcor/bd_fcor_cover.sv dv/llr/bd_llr_cover.sv
TOP_C := dv/model/bd_model.c dv/model/bd_rs.c dv/model/bd_obs.c
TOP_DEPS := $(TOP_SV) $(TOP_C) dv/top/bd_top_regs.svh dv/top/bd_top_tests.svh dv/top/bd_top_tests_retry.svh dv/top/bd_top_tests_sched.svh dv/top/bd_top_tests_time.svh dv/top/bd_top_tests_reset.svh dv/top/bd_top_tests_txlat.svh dv/top/bd_top_tests_drop.svh \
	dv/top/bd_top_tests_faults.svh dv/top/bd_top_tests_cut.svh dv/top/bd_top_tests_link.svh dv/top/bd_top_tests_rate.svh \
	dv/top/bd_top_credit.svh dv/top/bd_top.vlt \
	$(wildcard rtl/*.f rtl/*/*.f rtl/*.v rtl/*/*.v rtl/include/*.vh)

# Short marker periods, run in CI; the longest tests are listed first
TOP_TESTS ?= throughput_64@period=4,window=8000 bringup@ppm=200 ppm@ppm=-200 reset_core_b reset_rx_b \
	reset_core_a reset_rx_a fault uncorrectable prbs marker_max_skew inject tx_latency skew_over markers_15 \
	fcs_pair stuck_zero poison_no_retry

# Product marker period of 8,192 codewords, about 90,000 cycles to lock, so not in CI. The bypass switch at the
# marker periods from 512 codewords up takes about 500,000 cycles.
TOP_LONG_TESTS ?= throughput_64 throughput_jumbo throughput_mixed bypass_switch@max_period=13

# Fixed-latency tests, each with its own target; those that fail are listed in dv/known_issues.txt
TOP_KNOWN_TESTS ?= rx_latency bypass_latency bypass_switch bypass_switch_retry timestamps timestamps_incr

# RX stamps with the lanes in phase at the receiver, then after a relock, with skew and other bit offsets, and with
# retry on
TOP_KNOWN_TESTS += timestamps_phase timestamps_phase_retry

# Retry, credit and counter tests, one target each; they pass only with the retry and credit units in the port
TOP_RETRY_TESTS ?= retry_uncorr dr01_nack_in_replay dr02_nack_errors nack_symbol lost_replay retry_stuck_zero \
	retry_stamps credit_rate_64 credit_rate_mixed credit_rate_jumbo credit_gated dr03_lost_update \
	credit_reset_core credit_reset_rx counters link_down link_down_retry sched_lost_busy sched_refresh_jumbo \
	sched_low_age sched_low_small sched_slow_jumbo sched_nack_burst sched_nack_debt sched_wrap_full reset_open_held \
	credit_gate_stats reset_core_lanes

# Resets at many phases of traffic and link drops that cut a frame, one target each
TOP_RETRY_TESTS += reset_phases_rx reset_phases_core reset_phases_rx_retry reset_phases_core_retry link_down_cut

# Link drops with frames held in the MAC: remote fault with retry off, and a partner's new INIT with retry on
TOP_RETRY_TESTS += drop_held drop_init

# Frames across a loss of lock with retry off, on and switched off while the link is down, and frames held in
# the MAC as remote fault arrives
TOP_RETRY_TESTS += cut_relock cut_relock_retry cut_relock_retry_off held_remote

# Both lines cut in traffic until both ports show local fault: the sessions must return with retry on, and no part
# of a retry frame may follow when retry is switched off while the lines are cut
TOP_RETRY_TESTS += drop_both_retry retry_off_down

# B's core clock runs 150 ppm fast, so that the resets meet the crossing at every phase of the two clocks
TOP_OPTS_reset_phases_rx := @ppm=-150
TOP_OPTS_reset_phases_core := @ppm=-150
TOP_OPTS_reset_phases_rx_retry := @ppm=-150
TOP_OPTS_reset_phases_core_retry := @ppm=-150

# At N = 16 a period holds fewer IDLE words than a marker beat needs unless the frames are short, so the rate with
# larger frames is decided at N = 1,024
TOP_OPTS_credit_rate_mixed := @period=10,window=12000
TOP_OPTS_credit_rate_jumbo := @period=10,window=12000
TOP_OPTS_credit_gated := @period=10,window=12000

# ACK delay and replay buffer at a 2 us round trip, and count waits with three classes low, at N = 1,024, the
# shortest period at which 9,216-byte frames leave IDLE words for the markers. The round trip is run twice: with
# 425 cycles of line each way, and with the line delay that the budget leaves after the frame and the port paths.
TOP_RETRY_TESTS += ack_round_trip ack_round_trip_budget credit_low_three
TOP_OPTS_ack_round_trip := @delay=425,period=10,window=6000
TOP_OPTS_ack_round_trip_budget := @period=10,window=6000
TOP_OPTS_credit_low_three := @period=10,window=12000

# Review cases of message placement: a stale INIT_ACK after a link drop, a NACK that stays outstanding on a one-way
# link, and three messages in one slot beat
TOP_RETRY_TESTS += stale_init_ack nack_one_way msg_three
TOP_OPTS_nack_one_way := @period=10,window=12000
TOP_OPTS_msg_three := @period=10,window=12000

# TX latency with both clients at full rate, and with B's client at full rate while B sends NACKs
TOP_RETRY_TESTS += txlat_full txlat_nack

# MAC rate at N = 1,024 with short frames while an outstanding NACK is resent every 604 cycles
TOP_RETRY_TESTS += nack_rate_short
TOP_OPTS_nack_rate_short := @period=10

# Relock with symbol errors, FAULT words in bypass, credit of bad frames and credit switched on in traffic
TOP_RETRY_TESTS += relock_errors bypass_fault_word credit_bad_frames credit_enable_running

# Credit rate at the product marker period, not in CI for the same reason as the throughput tests
TOP_RETRY_LONG_TESTS ?= credit_rate_mixed@period=13,window=45000 sched_ack_age@period=13,window=30000

# Every top-level target that CI runs
TOP_CI_TARGETS := test-top $(addprefix test-top-,$(TOP_KNOWN_TESTS) $(TOP_RETRY_TESTS))


TOP_RUN = python3 dv/scripts/bd_top_run.py --sim $(TOP_OUT)/Vbd_top_tb --jobs $(TOP_JOBS) $(if $(SEED),--seed $(SEED))

# The test program is one coroutine of over 100,000 lines in the first file of the root class,
# which gcc takes several minutes over at -O1. It only waits on clocks and calls the checks, so
# that file is taken out of its output group and compiled at -O0, without the -O1 header cache.
# Unlike the unit builds, this build keeps its output groups, because no mutant copy reuses it.
TOP_PROGRAM := Vbd_top_tb___024root__0
top_own_file = cd $(TOP_OUT)/obj && if grep -q '"$(1).cpp"' Vbd_top_tb_vm_classes_[0-9]*.cpp; then \
	sed -i '/"$(1).cpp"/d' Vbd_top_tb_vm_classes_[0-9]*.cpp; \
	echo 'VM_CLASSES_FAST += $(1)' >> Vbd_top_tb_classes.mk; fi

# Compile the C++ at -O1, which builds in less than half the time of -O2 and simulates as fast
# Verilator generates the C++ first and exits, so its memory is free before the compile starts
# The testbench files are lint-clean under -Wall; RTL warnings are left to the lint target, so they do not stop this build
$(TOP_OUT)/Vbd_top_tb: $(TOP_DEPS) $(TOP_COVER)
	mkdir -p $(TOP_OUT)
	verilator --cc --exe --main --timing --assert --x-initial unique --timescale 1ps/1fs -Wall -Wno-fatal -j $(TOP_JOBS) \
		$(COVERAGE_FLAGS) --output-groups $(TOP_JOBS) \
		--top-module bd_top_tb -Mdir $(TOP_OUT)/obj -o ../Vbd_top_tb \
		-Irtl/include -Idv/top dv/top/bd_top.vlt -f rtl/bd_port.f $(TOP_SV) $(TOP_COVER) $(abspath $(TOP_C)) \
		-CFLAGS "-I$(abspath dv/model)" -LDFLAGS "-lz -lpthread"
	@$(call top_own_file,$(TOP_PROGRAM))
	$(MAKE) -C $(TOP_OUT)/obj -f Vbd_top_tb.mk -j $(TOP_JOBS) OPT_FAST=$(TOP_OPT_FAST) OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
		--eval '$(TOP_PROGRAM).o: override OPT_FAST := -O0' --eval '$(TOP_PROGRAM).o: override VK_PCH_I_FAST :='
	@$(call cov_wrap,$@,top)

# Build once when several top-level targets start together
.PHONY: top-sim
top-sim:
	mkdir -p $(TOP_OUT)
	flock $(TOP_OUT)/build.lock $(MAKE) --no-print-directory $(TOP_OUT)/Vbd_top_tb

test-top: top-sim
	$(TOP_RUN) --target $@ --out $(TOP_OUT)/$@ $(if $(TEST),$(TEST),$(TOP_TESTS))

test-top-long: top-sim
	$(TOP_RUN) --target $@ --out $(TOP_OUT)/$@ $(if $(TEST),$(TEST),$(TOP_LONG_TESTS))

$(addprefix test-top-,$(TOP_KNOWN_TESTS) $(TOP_RETRY_TESTS)): test-top-%: top-sim
	$(TOP_RUN) --target $@ --out $(TOP_OUT)/$@ $*$(TOP_OPTS_$*)

test-top-retry-long: top-sim
	$(TOP_RUN) --target $@ --out $(TOP_OUT)/$@ $(TOP_RETRY_LONG_TESTS)

.PHONY: test-top test-top-long test-top-retry-long $(addprefix test-top-,$(TOP_KNOWN_TESTS) $(TOP_RETRY_TESTS))
