# Port synthesis and unit layout in the OpenROAD flow scripts
REPO := $(abspath ..)
BUILD ?= $(REPO)/build/syn
FLOW_HOME ?= /opt/orfs/flow
UNITS ?= csr cdc mtx mrx pcs lane fenc fsyn fkes fcor cbf llr
STAGE ?= finish

# Sources of a file list, with the shared library added once
sources = $(sort $(addprefix $(REPO)/,$(filter %.v,$(shell cat $(REPO)/rtl/$(1)))) \
  $(wildcard $(REPO)/rtl/common/*.v))

# A unit too large to route in about an hour is laid out by parts, one module of
# it at a time (PART=bd_fkes_engine), from the same configuration and constraints.
PART ?=
home = $(BUILD)/$(1)$(if $(PART),-$(PART))
flow = $(MAKE) -C $(call home,$(1)) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(REPO)/syn/config.mk REPO=$(REPO) WORK_HOME=$(call home,$(1)) UNIT=$(1) \
  $(if $(PART),DESIGN_NAME=$(PART))

.PHONY: synth synth-glue synth-port pnr pnr-one pnr-report time

# Synthesize every unit at full size in a Yosys process of its own, then time the
# port from the unit netlists in OpenSTA. A unit past the memory or time limit
# fails, because the full-size port must fit one 24 GB machine.
PORT_UNITS = fkes llr mtx lane fcor fsyn fenc csr cdc pcs mrx cbf
SYNTH_KB ?= 16000000
SYNTH_SECONDS ?= 3600

full_home = $(BUILD)/full/$(1)
full_netlist = $(call full_home,$(1))/results/asap7/bd_$(1)/base/1_2_yosys.v
full_flow = ulimit -v $(SYNTH_KB) && timeout $(SYNTH_SECONDS) \
  $(MAKE) -C $(call full_home,$(1)) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(REPO)/syn/config.mk REPO=$(REPO) WORK_HOME=$(call full_home,$(1)) UNIT=$(1)

# Parameters the port gives its units
# The crossing takes its widths and reset value from the port's register map, so
# they are repeated here. The port timing run fails to link if a width differs.
# The quote of the reset value is escaped for the two shells that the flow passes
# it through, because one bare quote ends the flow's own quoting.
top_params_fenc = SYMS 100
top_params_fsyn = SYMS 100
top_params_fcor = SYMS 100
top_params_cdc = STAT_W 49 CNT_N 39 CNT_EV_W 8 CFG_W 78 CFG_RESET 78\'\''h085a0fa09c40000cf850

# Go on past a failing unit so that one run shows every failure
synth:
	@failed=; for unit in $(PORT_UNITS) glue; do \
	  echo "synth $$unit"; $(MAKE) synth-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi
	$(MAKE) synth-port

# Time the port again from the netlists in place, after one unit was synthesized anew
# A unit named in SYNTH_MISSING_UNITS is left out and kept as a black box, so that
# the port can be timed before every netlist exists. Paths to and from it are not timed.
SYNTH_MISSING_UNITS ?=
synth-port:
	$(call synth_timing,port,bd_port,$(foreach unit,$(filter-out $(SYNTH_MISSING_UNITS),$(PORT_UNITS)) port,$(call full_netlist,$(unit))))

synth-glue:
	mkdir -p $(call full_home,port)
	$(call full_flow,port) DESIGN_NAME=bd_port VERILOG_LIST="$(call sources,bd_port.f)" \
	  SYNTH_BLACKBOXES="$(addprefix bd_,$(PORT_UNITS))" $(call full_netlist,port)

synth-%:
	mkdir -p $(call full_home,$*)
	$(call full_flow,$*) VERILOG_LIST="$(call sources,$*/$*.f)" \
	  VERILOG_TOP_PARAMS="$(top_params_$*)" $(call full_netlist,$*)
	$(call synth_timing,$*,bd_$*,$(call full_netlist,$*))

# Time netlists in OpenSTA alone, because OpenROAD would also build a layout database
# of every cell
synth_timing = $(call full_flow,$(1)) DESIGN_NAME=$(2) VERILOG_LIST= \
  OPENROAD_EXE=$$(command -v sta) SYNTH_NETLISTS="$(3)" \
  RUN_SCRIPT=$(REPO)/syn/report_synth.tcl RUN_LOG_NAME_STEM=synth_timing run

# Layout plan
# A unit named here is laid out by the modules listed, one at a time, because it is
# past 40,000 cells after synthesis. Every other unit is laid out whole.
layout_parts_fcor =
layout_parts_fenc =
layout_parts_fkes =
layout_parts_lane =
layout_parts_llr =
layout_parts_pcs =
layout_parts_mtx =
layout_parts_mrx =

# One layout per unit, or per part of a unit (unit.part), or the part given in PART
layouts = $(foreach unit,$(1),$(if $(PART),$(unit).$(PART),$(if $(strip $(layout_parts_$(unit))),\
  $(addprefix $(unit).,$(layout_parts_$(unit))),$(unit))))
LAYOUTS = $(call layouts,$(UNITS))
layout_unit = $(word 1,$(subst ., ,$(1)))
layout_part = $(word 2,$(subst ., ,$(1)))
RESULTS = $(BUILD)/results

# Lay out each unit or part to route and check its figures, or stop early with STAGE=grt
# A failing layout does not stop the others, so one run shows every failure. Each
# layout leaves its exit status in $(RESULTS), and the summary fails on any failure.
# Layouts are independent, so make -j2 runs two at a time where memory allows.
pnr: $(addprefix layout-,$(LAYOUTS))
	@echo "pnr summary, stage $(STAGE)"; failed=; \
	for layout in $(LAYOUTS); do \
	  status=$$(cat $(RESULTS)/$$layout.$(STAGE) 2>/dev/null || echo missing); \
	  echo "  $$layout: $$status"; \
	  [ "$$status" = pass ] || failed="$$failed $$layout"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

layout-%:
	@mkdir -p $(RESULTS) && rm -f $(RESULTS)/$*.$(STAGE)
	@echo "pnr $(call layout_unit,$*) $(call layout_part,$*) $(STAGE)"
	@if $(MAKE) pnr-one UNITS=$(call layout_unit,$*) PART=$(call layout_part,$*); \
	then echo pass > $(RESULTS)/$*.$(STAGE); else echo fail > $(RESULTS)/$*.$(STAGE); fi

# Run the flow of one unit or part, then its checks
pnr-one:
	mkdir -p $(call home,$(UNITS))
	$(call flow,$(UNITS)) VERILOG_LIST="$(call sources,$(UNITS)/$(UNITS).f)" $(STAGE)
	$(if $(filter finish grt,$(STAGE)),$(MAKE) pnr-report)

# Report cells, slack at both corners, router violations and open nets of a finished
# unit, or the slack after global routing with STAGE=grt
pnr-report:
	@$(foreach unit,$(UNITS),echo "pnr-report $(unit) $(PART)" && \
	  $(call flow,$(unit)) VERILOG_LIST="$(call sources,$(unit)/$(unit).f)" \
	  RUN_SCRIPT=$(REPO)/syn/report_unit.tcl RUN_LOG_NAME_STEM=$(if $(filter grt,$(STAGE)),5,6)_unit run &&) true

# Time each unit after synthesis
time:
	$(MAKE) pnr STAGE=floorplan
