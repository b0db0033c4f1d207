# DESIGN_NAME, DESIGN_NICKNAME, VERILOG_FILES and VERILOG_TOP_PARAMS come from
# the command line set up in syn/flow.mk.
SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export SDC_FILE = $(SYN_DIR)constraint.sdc
export PRE_CTS_TCL = $(SYN_DIR)cts.tcl

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export VERILOG_DEFINES = -D CN_ASAP7_MACROS
export ADDER_MAP_FILE :=

# A unit top takes its interface ports as flat ports named after the modport
# signals (axi.ar_valid), so the units synthesize without wrappers.
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# MACROS
RAM_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40

# The router has 1,468 ports and about 6,500 cells. At 40% its die edge would
# need a pin on four of every five tracks, and the detailed route did not
# converge, so the die is sized for the pins instead.
ifeq ($(DESIGN_NAME),cn_noc_router)
export CORE_UTILIZATION = 10
endif
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
