# ============================================================================
# config.mk : layout settings of one unit, ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Unit
# ----------------------------------------------------------------------------
# PNR_UNIT names the unit (ingress, canceller, ...) and PNR_PREFIX its block
# (cwk_vce, cwk_pcd). Paths are taken from the place of this file, so the
# flow may run from any folder.
$(if $(PNR_UNIT),,$(error PNR_UNIT must name the unit to lay out))
PNR_PREFIX    ?= cwk_vce
PNR_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
PNR_BUILD_DIR ?= $(PNR_ROOT)/build/pnr
PNR_UNIT_DIR  := $(PNR_BUILD_DIR)/$(PNR_UNIT)

export DESIGN_NAME         = $(PNR_PREFIX)_$(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export PLATFORM            = asap7
export WORK_HOME           = $(PNR_UNIT_DIR)/flow

export SYNTH_NETLIST_FILES = $(PNR_UNIT_DIR)/syn/$(DESIGN_NAME).v
export SDC_FILE            = $(PNR_ROOT)/syn/pnr/cwk_vce_pnr.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# WC is SS at 0.63 V and 100 C, BC is FF at 0.77 V and 25 C. The platform's
# own CORNER is BC, which the flow takes wherever it reads one corner only, so
# WC is set in its place.
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# The monitor and the register unit have far more ports than their logic
# needs for its own area (5,711 and 4,185 pins at full size), so they get a
# lower utilization and pins are placed on every track to fit them on the
# edge. The precoder's coefficient store and the updater's commit unit are
# mostly register file tiles, whose pin edges need room for the router. The
# commit unit's core is made large enough for its two tiles to stand apart
# with their pin edges out, as macros_upd_commit.tcl places them.
PNR_UTILIZATION            = 40
PNR_UTILIZATION_monitor    = 25
PNR_UTILIZATION_regs       = 30
PNR_UTILIZATION_coef_store = 30
PNR_UTILIZATION_upd_commit = 15

export CORE_UTILIZATION    = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),$(PNR_UTILIZATION))
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 10 ps above zero because repair sees estimated wires,
# while the final check runs on the extracted ones.
export SETUP_SLACK_MARGIN  = 0
export HOLD_SLACK_MARGIN   = 10

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# In the canceller only the updater's commit buffer holds over 4,096 bits at
# full size. It is built from two register file tiles in the full-size commit
# unit, and from flops in the updater laid out at 2 lines and 4 tones. The
# precoder's coefficient store keeps its two staging buffers in four register
# file tiles at full size. The coefficient, tap and both precoder RAMs are
# ports. The tile has one Liberty view, which
# serves both corners, and no GDS. The power grid of pdn_tiles.tcl keeps the
# core straps out of a halo around each tile and feeds its M4 rails, because
# core straps across the tile pins left the router with shorts and spacing
# faults. The tiles are kept 4 um apart, as 2 um left too few tracks to the
# pins on their left edges.
PNR_MACRO_UNITS = cwk_pcd_coef_store cwk_vce_upd_commit

ifneq ($(filter $(DESIGN_NAME),$(PNR_MACRO_UNITS)),)
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 4 4
export PDN_TCL             = $(PNR_ROOT)/syn/pnr/pdn_tiles.tcl
export GDS_ALLOW_EMPTY     = fake.*
endif

ifeq ($(DESIGN_NAME),cwk_vce_upd_commit)
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/macros_upd_commit.tcl
endif
