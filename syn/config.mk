# OpenROAD flow configuration

# Select the unit on the command line, for example OYX_UNIT=oyx_eq, because
# synth and every layout share this file
OYX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
OYX_UNIT ?= oyx_top
OYX_FILELISTS ?= rtl/oyx.f

export PLATFORM = asap7
export DESIGN_NAME = $(OYX_UNIT)
export DESIGN_NICKNAME = $(OYX_UNIT)

# Sources
# Drop comments and include options from the file lists, and make every path
# absolute because the flow runs from its own directory
OYX_SOURCES := $(shell sed -e 's|//.*||' -e '/^[[:space:]]*+/d' \
  $(addprefix $(OYX_ROOT)/,$(OYX_FILELISTS)))
export VERILOG_FILES = $(addprefix $(OYX_ROOT)/,$(OYX_SOURCES))
export VERILOG_INCLUDE_DIRS = $(OYX_ROOT)/rtl
export SDC_FILE = $(OYX_ROOT)/syn/constraint.sdc

# Reduced sizes for layout
# The full QR engine and equalizer are too large to route in the memory of one
# machine, so make pnr (OYX_LAYOUT=1, in its own work folder) lays them out
# with two lanes (N up to 2) and one layer per cycle. make synth keeps the
# product size.
ifeq ($(OYX_LAYOUT),1)
ifeq ($(OYX_UNIT),oyx_qrd)
export VERILOG_TOP_PARAMS = Lanes 2
endif
ifeq ($(OYX_UNIT),oyx_eq)
export VERILOG_TOP_PARAMS = LayersPerCycle 1
endif
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
OYX_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 \
  fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(OYX_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(OYX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Timing repair
# Repair hold to 20 ps, because detailed routing moves the slack of the
# shortest paths by a few picoseconds after the last repair
export HOLD_SLACK_MARGIN = 20
