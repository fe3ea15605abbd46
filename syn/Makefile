# Synthesis of the full port and unit-by-unit layout in the OpenROAD flow
REPO := $(abspath ..)
BUILD ?= $(REPO)/build/syn
UNITS ?= fkes fsyn fcor fenc pcs cdc lane mtx mrx csr

.PHONY: synth pnr

# Synthesize and time the whole port at 100 symbols a cycle
synth:
	mkdir -p $(BUILD)/port
	cd $(BUILD)/port && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/config.mk \
	  UNIT=port DESIGN_NAME=bd_port SYNTH_PARAMETERS= REPO=$(REPO) \
	  VERILOG_LIST="$$(sed 's|^|$(REPO)/|' $(REPO)/rtl/bd_port.f | grep '\.v$$' | tr '\n' ' ')" \
	  WORK_HOME=$(BUILD)/port synth

# Lay out each unit from one config and SDC
pnr:
	@for unit in $(UNITS); do \
	  mkdir -p $(BUILD)/$$unit; \
	  echo "pnr: $$unit"; \
	  ( cd $(BUILD)/$$unit && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/config.mk \
	    UNIT=$$unit REPO=$(REPO) WORK_HOME=$(BUILD)/$$unit \
	    VERILOG_LIST="$$(sed 's|^|$(REPO)/|' $(REPO)/rtl/$$unit/$$unit.f | grep '\.v$$' | tr '\n' ' ') $(REPO)/rtl/common/bd_ram_1r1w.v $(REPO)/rtl/common/bd_ram_1p.v" ) || exit 1; \
	done
