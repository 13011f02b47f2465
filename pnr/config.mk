# Read by the flow's Makefile for one unit. The caller sets PNR_TOP, PNR_NETLIST,
# PNR_SDC, PNR_UNIT_SDC and PNR_HOOKS.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)
export PNR_UNIT_SDC

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC

# memory macros
PNR_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 fakeram_256x64 \
  fakeram_256x128 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# A unit has thousands of ports, more than a die of its size takes at every
# second track, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# per-corner timing and open nets of the final layout
export POST_FINAL_REPORT_TCL = $(PNR_HOOKS)/signoff.tcl
