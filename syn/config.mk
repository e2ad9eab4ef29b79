# ORFS configuration for Gavotte-CC on ASAP7

GV_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GV_BUILD ?= large
GV_FILELIST := $(GV_REPO)/rtl/gv_$(GV_BUILD).f
GV_MACRO_NAMES := fakeram_32x46 fakeram_64x20 fakeram7_64x21 fakeram_64x22 fakeram7_64x25 \
  fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram_256x64 \
  fakeram_256x128 fakeram7_256x256 fakeram_512x8 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# Sources and the BUILD parameter come from the build's file list
gv_f_lines = $(shell sed -e 's://.*$$::' $(1))
GV_SOURCES := $(filter-out -%,$(call gv_f_lines,$(GV_FILELIST)))
GV_BUILD_VALUE := $(patsubst -GBUILD=%,%,$(filter -GBUILD=%,$(call gv_f_lines,$(GV_FILELIST))))

export PLATFORM = asap7
export VERILOG_FILES = $(addprefix $(GV_REPO)/rtl/,$(GV_SOURCES)) \
  $(GV_REPO)/rtl/gv_ram_1rw_tile.sv $(GV_REPO)/rtl/gv_ram_1r1w_tile.sv
export VERILOG_DEFINES = -D GV_ASAP7_MACROS
export SDC_FILE = $(GV_REPO)/syn/constraints.sdc

# The block, or one module alone with its default parameters (the large
# build's) unless GV_TOP_PARAMS gives others as name and value pairs
GV_TOP ?= gv_top
GV_TOP_PARAMS ?=
export DESIGN_NAME = $(GV_TOP)
ifeq ($(GV_TOP),gv_top)
  export DESIGN_NICKNAME = gavotte_cc_$(GV_BUILD)
  export VERILOG_TOP_PARAMS = BUILD $(GV_BUILD_VALUE) $(GV_TOP_PARAMS)
else
  export DESIGN_NICKNAME = $(GV_TOP)
  export VERILOG_TOP_PARAMS = $(GV_TOP_PARAMS)
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --relax-enum-conversions
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Keep the module hierarchy, so cells and slack can be told apart by unit
export SYNTH_HIERARCHICAL ?= 1

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
export ADDITIONAL_LEFS = $(foreach macro,$(GV_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GV_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Layout
export PRE_CTS_TCL = $(GV_REPO)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GV_REPO)/syn/pnr_repair.tcl
