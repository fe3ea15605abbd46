# Port synthesis and unit layout in the OpenROAD flow scripts
REPO := $(abspath ..)
BUILD ?= $(REPO)/build/syn
FLOW_HOME ?= /opt/orfs/flow
UNITS ?= csr cdc mtx mrx pcs lane fenc fsyn fcor fkes
STAGE ?= finish

# Sources of a file list, with the shared library added once
sources = $(sort $(addprefix $(REPO)/,$(filter %.v,$(shell cat $(REPO)/rtl/$(1)))) \
  $(wildcard $(REPO)/rtl/common/*.v))

flow = $(MAKE) -C $(BUILD)/$(1) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(REPO)/syn/config.mk REPO=$(REPO) WORK_HOME=$(BUILD)/$(1) UNIT=$(1)

.PHONY: synth synth-units pnr time

# Synthesize the port at full width and time it after floorplan
synth:
	mkdir -p $(BUILD)/port
	$(call flow,port) DESIGN_NAME=bd_port VERILOG_LIST="$(call sources,bd_port.f)" floorplan

# Synthesize the port with every unit kept as a module of its own and time the joined
# netlist after synthesis. Technology mapping then runs one unit at a time, which keeps
# the peak memory within a shared machine.
PORT_UNITS = csr mtx pcs lane fenc fsyn fkes fcor cdc mrx cbf llr

# The front end names each unit bd_<unit>$bd_port.u_<unit>. The dollar sign passes a
# make expansion, a shell echo, a bash command line and the export to Yosys in the
# flow, so it is escaped once for each.
KEEP_SEP = \\\$$$$\\\$$$$

synth-units:
	mkdir -p $(BUILD)/port_units
	$(call flow,port_units) DESIGN_NAME=bd_port VERILOG_LIST="$(call sources,bd_port.f)" \
	  SYNTH_KEEP_MODULES='$(foreach unit,$(PORT_UNITS),bd_$(unit)$(KEEP_SEP)bd_port.u_$(unit))' synth-report
	$(call flow,port_units) DESIGN_NAME=bd_port VERILOG_LIST="$(call sources,bd_port.f)" RUN_SCRIPT=$(REPO)/syn/report_units.tcl \
	  RUN_LOG_NAME_STEM=1_units run

# Lay out each unit to route, or stop early with STAGE=floorplan
pnr:
	@$(foreach unit,$(UNITS),mkdir -p $(BUILD)/$(unit) && \
	  echo "pnr $(unit) $(STAGE)" && \
	  $(call flow,$(unit)) VERILOG_LIST="$(call sources,$(unit)/$(unit).f)" $(STAGE) &&) true

# Time each unit after synthesis
time:
	$(MAKE) pnr STAGE=floorplan
