# OpenROAD flow configuration for ASAP7
export PLATFORM = asap7
export DESIGN_NAME ?= bd_$(UNIT)
export DESIGN_NICKNAME = bd_$(UNIT)
export VERILOG_FILES = $(VERILOG_LIST)
export VERILOG_INCLUDE_DIRS = $(REPO)/rtl/include
export VERILOG_DEFINES = -DBD_ASAP7_MACROS
export SDC_FILE = $(REPO)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC

# Repair hold with margin, because detailed routing adds hold violations at BC
# fsyn gets 20 ps, because its detailed route took more than 10 ps of hold from
# a write address pin of a codeword buffer macro.
export HOLD_SLACK_MARGIN ?= $(if $(filter fsyn,$(UNIT)),20,10)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros the RAM wrappers can instantiate
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_64x256 fakeram7_128x64 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# bd_llr_rx gets a larger die, because its 2,727 ports do not fit the 2,160 pin
# positions on the edge of a die at 40 %.
core_utilization_bd_llr_rx = 25
export CORE_UTILIZATION ?= $(or $(core_utilization_$(DESIGN_NAME)),40)
export PLACE_DENSITY ?= 0.55

# Decoder units are laid out at 20 symbols a cycle, and lane with four marker
# candidates and eight delay words a lane
layout_params_lane = TRACKS 4 FIFO_DEPTH 8
export VERILOG_TOP_PARAMS ?= $(if $(filter fenc fsyn fkes fcor,$(UNIT)),SYMS 20,$(layout_params_$(UNIT)))
