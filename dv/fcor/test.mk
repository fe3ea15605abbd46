# fcor unit test

BUILD ?= build
FCOR_BUILD := $(BUILD)/fcor
FCOR_DV := dv/fcor
FCOR_VFLAGS = --binary --timing --timescale 1ns/1ps --assert --x-initial unique $(COVERAGE_FLAGS) -Wno-fatal -Wno-lint \
	-Wno-style -Irtl/include -Idv/top -j $(JOBS) --top-module tb_fcor -MAKEFLAGS "OPT_FAST=-O1" --unroll-count 4 \
	-CFLAGS "-I$(abspath dv/model)" -LDFLAGS "-lz -lpthread"
FCOR_SRCS := $(shell cat rtl/fcor/fcor.f) $(FCOR_DV)/bd_fcor_checker.sv $(FCOR_DV)/tb_fcor.sv
FCOR_KES_SRCS := $(shell cat rtl/fkes/fkes.f 2>/dev/null)
FCOR_SYN_SRCS := $(shell cat rtl/fsyn/fsyn.f 2>/dev/null)
FCOR_OBS_SRCS := dv/top/bd_top_if.sv dv/top/bd_top_pkg.sv dv/top/bd_top_observer.sv dv/top/bd_top_bind.sv
FCOR_OBS_C := dv/model/bd_model.c dv/model/bd_rs.c dv/model/bd_obs.c
FCOR_DEPS := $(FCOR_SRCS) $(FCOR_KES_SRCS) $(FCOR_SYN_SRCS) $(FCOR_OBS_SRCS) $(FCOR_OBS_C) dv/fcor/bd_fcor_cover.sv \
	$(wildcard rtl/include/*.vh) dv/fcor/test.mk
FCOR_RUN := +verilator+rand+reset+2
FCOR_STIM := $(FCOR_BUILD)/mix.txt $(FCOR_BUILD)/alarm.txt $(FCOR_BUILD)/switch.txt $(FCOR_BUILD)/relock.txt $(FCOR_BUILD)/tail.txt \
	$(FCOR_BUILD)/stamp.txt
FCOR_LANE_SRCS := $(shell cat rtl/lane/lane.f)
FCOR_STAMP_DEPS := $(FCOR_LANE_SRCS) $(FCOR_SYN_SRCS) $(FCOR_KES_SRCS) $(shell cat rtl/fcor/fcor.f) \
	$(FCOR_DV)/bd_fcor_checker.sv dv/lane/bd_lane_checker.sv $(FCOR_DV)/tb_fcor_stamp.sv $(wildcard rtl/include/*.vh) \
	dv/fcor/test.mk

# Buffer delay, solver latency and verdict latency of each width, as the specification gives them
FCOR_TIMES_s100 := -GD=32 -GFKES=16 -GVERDICT=7
FCOR_TIMES_s20 := -GD=76 -GFKES=16 -GVERDICT=20

.PHONY: test-fcor

# Testbench builds at 100 and 20 symbols a cycle, each with the real syndrome unit and solver
# for the chained runs and the codeword observer of the top level for the reedsolo check
$(FCOR_BUILD)/s%/Vtb_fcor: $(FCOR_DEPS)
	@mkdir -p $(@D)
	verilator $(FCOR_VFLAGS) -GSYMS=$* $(FCOR_TIMES_s$*) -GLSYN=2 --Mdir $(@D) \
		$(FCOR_SYN_SRCS) $(FCOR_KES_SRCS) $(FCOR_OBS_SRCS) $(FCOR_SRCS) dv/fcor/bd_fcor_cover.sv \
		$(abspath $(FCOR_OBS_C)) > $(@D)/build.log
	@$(call cov_wrap,$@,fcor-$(notdir $(@D)))

# RX stamps behind the lane unit, with the real syndrome unit and solver
$(FCOR_BUILD)/stamp/Vtb_fcor_stamp: $(FCOR_STAMP_DEPS)
	@mkdir -p $(@D)
	verilator --binary --timing --timescale 1ns/1ps --assert --x-initial unique $(COVERAGE_FLAGS) -Wno-fatal -Wno-lint \
		-Wno-style -Irtl/include -j $(JOBS) --top-module tb_fcor_stamp -MAKEFLAGS "OPT_FAST=-O1" --Mdir $(@D) \
		$(FCOR_LANE_SRCS) $(FCOR_SYN_SRCS) $(FCOR_KES_SRCS) $(shell cat rtl/fcor/fcor.f) $(FCOR_DV)/bd_fcor_checker.sv \
		dv/lane/bd_lane_checker.sv $(FCOR_DV)/tb_fcor_stamp.sv > $(@D)/build.log
	@$(call cov_wrap,$@,fcor-stamp)

# Codeword streams
$(FCOR_BUILD)/mix.txt: $(FCOR_DV)/gen_fcor.py
	@mkdir -p $(@D)
	python3 $< --count 400 --seed 11 --mk-period 8 --out $@

$(FCOR_BUILD)/alarm.txt: $(FCOR_DV)/gen_fcor.py
	@mkdir -p $(@D)
	python3 $< --count 150 --seed 12 --mk-period 4 --profile alarm --out $@

$(FCOR_BUILD)/switch.txt: $(FCOR_DV)/gen_fcor.py
	@mkdir -p $(@D)
	python3 $< --count 200 --seed 13 --mk-period 4 --out $@

$(FCOR_BUILD)/relock.txt: $(FCOR_DV)/gen_fcor.py
	@mkdir -p $(@D)
	python3 $< --count 240 --seed 14 --mk-period 8 --profile relock --out $@

# Marker codewords whose line is zero from one symbol on, after three relocks
$(FCOR_BUILD)/tail.txt: $(FCOR_DV)/gen_fcor.py
	@mkdir -p $(@D)
	python3 $< --count 120 --seed 15 --mk-period 4 --profile tail --out $@

# Clean markers and correctable data codewords, for the lanes to stay locked
$(FCOR_BUILD)/stamp.txt: $(FCOR_DV)/gen_fcor.py
	@mkdir -p $(@D)
	python3 $< --count 300 --seed 16 --mk-period 8 --profile stamp --out $@

test-fcor: $(FCOR_BUILD)/s100/Vtb_fcor $(FCOR_BUILD)/s20/Vtb_fcor $(FCOR_BUILD)/stamp/Vtb_fcor_stamp $(FCOR_STIM)
	@python3 $(FCOR_DV)/run_fcor.py $(FCOR_BUILD) $(FCOR_RUN)
