# Layout settings shared by every variant

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

BZT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Read the shipped file list at the layout size, with the RAM macros
export VERILOG_FILES = $(addprefix $(BZT_ROOT)/,$(shell sed -e 's/\#.*//' -e '/^-/d' $(BZT_ROOT)/rtl/$(BZT_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(BZT_ROOT)/rtl
export VERILOG_DEFINES = -D BZT_RAM_MACROS=1
export SYNTH_HDL_FRONTEND = slang

# Time at the slow and fast corners, the slow one first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrapper
BZT_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(BZT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BZT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# Spread the cells over the rows, to leave room near the inputs for their
# hold buffers and for the wires around the RAM macros
export PLACE_DENSITY ?= 0.40

# Report the slack of each corner after routing
export POST_FINAL_REPORT_TCL = $(BZT_ROOT)/pnr/corner_report.tcl
