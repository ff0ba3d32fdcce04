# =============================================================================
# syn/config.mk : layout build settings for the OpenROAD flow
# =============================================================================
# The netlist comes from synthesis of the 32-lane build (SYNTH_NETLIST_FILES,
# set by make pnr), so the flow's own synthesis only copies it. PNR_TOP names
# the block, sk_ldpc_top unless a unit is taken alone.

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
PNR_TOP ?= sk_ldpc_top
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM         = asap7
export DESIGN_NAME      = $(PNR_TOP)
export DESIGN_NICKNAME  = $(PNR_TOP)
export SDC_FILE         = $(SYN_DIR)constraints.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Setup is signed off at WC (SS, 0.63 V, 100 C) and hold at BC (FF, 0.77 V,
# 25 C). Both corners carry the macro libraries.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# Every platform RAM that the netlist instantiates, found by name.
MACRO_NAMES := $(sort $(shell grep -ohE '\b(fakeram7?_[0-9]+x[0-9]+|fakeregfile_[0-9]+x[0-9]+)\b' \
	$(SYNTH_NETLIST_FILES) 2> /dev/null))

export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired to a 10 ps margin, because detailed routing can move a path
# repaired to exactly zero slightly below it (seen at -0.2 ps at BC).
export HOLD_SLACK_MARGIN = 10
