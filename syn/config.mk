# Cassis-L1CT flow configuration for ASAP7
#
# Used as DESIGN_CONFIG by the stock OpenROAD flow for the top and for each
# unit: set DESIGN_NAME to l1c_top or to a unit name on the make command line.

L1C_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
L1C_ROOT := $(abspath $(L1C_SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME ?= l1c_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources and constraints
export VERILOG_FILES := $(shell $(L1C_SYN_DIR)/flist.sh $(L1C_ROOT)/rtl/l1c.f $(DESIGN_NAME))
ifeq ($(strip $(VERILOG_FILES)),)
  $(error no source files for $(DESIGN_NAME), see the flist.sh message above)
endif
export SDC_FILE = $(L1C_SYN_DIR)/constraints.sdc

# Synthesis
#
# Units carry SystemVerilog interfaces on their ports, so slang is told to
# accept them at the top and flattens each into one port per signal.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS ?= -noabc
export ADDER_MAP_FILE =

# Memory macros
#
# The fakeram and fakeregfile Liberty files use ns and pF and come in one
# corner only, so the same file serves both corners.
L1C_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(L1C_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(L1C_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement of each design
#
# These settings act from the floorplan step on, so synth.sh leaves floorplan.mk out of the hash
# that marks a netlist stale, and a floorplan change does not synthesize a unit again.
include $(L1C_SYN_DIR)/floorplan.mk

# Hold margin
#
# Detailed routing moved the hold slack of the spy's buffer macro data pins
# down by about 11 ps after the last hold repair, and no repair runs after it,
# so layouts repair hold to 20 ps instead of 0. The readout ring sets its own
# margin in floorplan.mk.
export HOLD_SLACK_MARGIN ?= 20

# Reset timing after placement
#
# The SDC leaves the reset out until placement, and this hook brings it back
# before clock tree synthesis, whose SDC every later step reads.
export PRE_CTS_TCL = $(L1C_SYN_DIR)/reset_timing.tcl

# Port delays after clock tree synthesis
#
# The SDC bounds each port by the clock arrivals at its registers, which exist
# only once the tree is built. This hook reads it again after clock tree
# synthesis, and the SDC that the flow writes then carries the bounds into
# global routing, whose repair fixes hold against them. The corner report reads
# it again with the routed clock before it times the layout.
export POST_CTS_TCL = $(L1C_SYN_DIR)/clock_bound.tcl

export NUM_CORES ?= 2

# Unit layouts at the reduced geometry
#
# GEOMETRY=reduced builds the reduced grid of the package. synth.sh keeps its
# runs in a folder of their own, so the two sizes of a unit never share results.
export GEOMETRY ?= full
ifeq ($(GEOMETRY),reduced)
  export VERILOG_DEFINES = -DL1C_GEOMETRY_REDUCED
else ifneq ($(GEOMETRY),full)
  $(error GEOMETRY is $(GEOMETRY), expected full or reduced)
endif

# Corner report for the layout table, written after the final report
export POST_FINAL_REPORT_TCL = $(L1C_SYN_DIR)/corner_report.tcl
