# Unit layout on asap7, one unit at a time (UNIT=fxn_rate)

ifeq ($(FXN_ROOT),)
  FXN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
UNIT ?= fxn_top
# A part of a unit keeps its list in the unit's folder (rtl/dmov/fxn_dmov_land.f)
UNIT_LIST = $(firstword $(wildcard $(FXN_ROOT)/rtl/*/$(UNIT).f))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Package and library first, then the files of the unit list and of the unit lists it names
UNIT_FILES = $(shell test -f $(UNIT_LIST) && cd $(FXN_ROOT) && rtl/flatten_list.sh $(UNIT_LIST) | grep -v -E '^[-+]')
export VERILOG_FILES = $(FXN_ROOT)/rtl/pkg/fxn_pkg.sv \
                       $(sort $(wildcard $(FXN_ROOT)/rtl/lib/fxn_lib_*.sv)) \
                       $(addprefix $(FXN_ROOT)/,$(filter-out rtl/pkg/% rtl/lib/%,$(UNIT_FILES)))
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(FXN_ROOT)/syn/fxn.sdc

# SRAM macros
MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
         fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram_256x128 \
         fakeram_256x64 fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export SYNTH_MEMORY_MAX_BITS = 4096
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
# Keep RAM macros about 10 um apart. With 2 um halos the macros of fxn_cpl were
# placed under 1 um apart, with no room for the wires of their M4 pins
export MACRO_PLACE_HALO = 10 10
# Align the macros' edge pins to the tracks above them, and keep vias off the pins
export POST_MACRO_PLACE_TCL = $(FXN_ROOT)/syn/macro_snap.tcl
# Keep the supply straps off the macros' pin edges
export PDN_TCL = $(FXN_ROOT)/syn/pdn.tcl
# Let hold repair after the clock tree insert more buffers than the stock limit
export POST_CTS_TCL = $(FXN_ROOT)/syn/post_cts.tcl
export TNS_END_PERCENT = 100

# Repair hold with 20 ps to spare. The extracted wires of the final layout left
# register loops about 5 ps short of the repair's estimate at the fast corner, and
# register copies in fxn_cvs 12 ps short, where the two flops hang on branches of
# the clock tree that part near its root
export HOLD_SLACK_MARGIN = 20

# Keep 20 ps of setup slack in repair, including hold repair, because the final
# wires left an input path of fxn_cpl 5 ps short of the estimate made there
export SETUP_SLACK_MARGIN = 20

# Keep 70 ps in fxn_dmov_grant, where a path from the input piece through hold
# buffers ended 13.7 ps short on the final wires after 38.6 ps on the global routes,
# and in fxn_dmov_drain, where a path from hin_evt_valid through 50 hold buffers
# ended 58.7 ps short. Hold repair keeps the same setup slack where it adds buffers
ifneq ($(filter $(UNIT),fxn_dmov_grant fxn_dmov_drain),)
  export SETUP_SLACK_MARGIN = 70
endif

# Pins on two layer pairs and every track, because the units carry up to
# several thousand port bits on a die sized by their cells
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
