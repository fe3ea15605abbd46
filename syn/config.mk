# OpenROAD flow configuration for ASAP7, one unit at a time (UNIT=fkes etc.)
export PLATFORM = asap7
export DESIGN_NAME ?= bd_$(UNIT)
export DESIGN_NICKNAME = bd_$(UNIT)
export VERILOG_FILES = $(VERILOG_LIST)
export VERILOG_INCLUDE_DIRS = $(REPO)/rtl/include
export VERILOG_DEFINES = -DBD_ASAP7_MACROS
export SDC_FILE = $(REPO)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
# Decoder units are laid out at 20 symbols a cycle
export SYNTH_PARAMETERS ?= $(if $(filter fenc fsyn fcor,$(UNIT)),SYMS=20,)
