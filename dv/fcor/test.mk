# fcor unit test

BUILD ?= build
FCOR_BUILD := $(BUILD)/fcor
FCOR_DV := dv/fcor
FCOR_VFLAGS = --binary --timing --timescale 1ns/1ps --assert --x-initial unique $(COVERAGE_FLAGS) -Wno-fatal -Wno-lint \
	-Wno-style -Irtl/include -j $(JOBS) --top-module tb_fcor -MAKEFLAGS "OPT_FAST=-O1" --unroll-count 4
FCOR_SRCS := $(shell cat rtl/fcor/fcor.f) $(FCOR_DV)/bd_fcor_checker.sv $(FCOR_DV)/tb_fcor.sv
FCOR_KES_SRCS := $(shell cat rtl/fkes/fkes.f 2>/dev/null)
FCOR_SYN_SRCS := $(shell cat rtl/fsyn/fsyn.f 2>/dev/null)
FCOR_RUN := +verilator+rand+reset+2
FCOR_STIM := $(FCOR_BUILD)/mix.txt $(FCOR_BUILD)/alarm.txt $(FCOR_BUILD)/switch.txt

.PHONY: test-fcor

# Testbench builds at 100 and 20 symbols a cycle, each with the real syndrome unit and solver
# for the chained runs
$(FCOR_BUILD)/s100/Vtb_fcor: $(FCOR_SRCS) $(FCOR_KES_SRCS) $(FCOR_SYN_SRCS) dv/fcor/bd_fcor_cover.sv
	@mkdir -p $(@D)
	verilator $(FCOR_VFLAGS) -GSYMS=100 -GD=32 -GLSYN=2 --Mdir $(@D) \
		$(FCOR_SYN_SRCS) $(FCOR_KES_SRCS) $(FCOR_SRCS) dv/fcor/bd_fcor_cover.sv > $(@D)/build.log
	@$(call cov_wrap,$@,fcor-$(notdir $(@D)))

$(FCOR_BUILD)/s20/Vtb_fcor: $(FCOR_SRCS) $(FCOR_KES_SRCS) $(FCOR_SYN_SRCS) dv/fcor/bd_fcor_cover.sv
	@mkdir -p $(@D)
	verilator $(FCOR_VFLAGS) -GSYMS=20 -GD=76 -GLSYN=2 --Mdir $(@D) \
		$(FCOR_SYN_SRCS) $(FCOR_KES_SRCS) $(FCOR_SRCS) dv/fcor/bd_fcor_cover.sv > $(@D)/build.log
	@$(call cov_wrap,$@,fcor-$(notdir $(@D)))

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

test-fcor: $(FCOR_BUILD)/s100/Vtb_fcor $(FCOR_BUILD)/s20/Vtb_fcor $(FCOR_STIM)
	@python3 $(FCOR_DV)/run_fcor.py $(FCOR_BUILD) $(FCOR_RUN)
