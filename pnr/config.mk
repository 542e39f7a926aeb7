# ============================================================================
# config.mk : layout settings shared by every unit, asap7
# ============================================================================

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60

# Units such as the query loader have far more ports than a die of their
# area has pin tracks on one layer pair, so pins take every track of M4 to M7
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# Hold is repaired to 20 ps above zero, because detailed routing took over
# 10 ps from paths that met hold on the estimated parasitics
export HOLD_SLACK_MARGIN   = 20
export POST_CTS_TCL        = $(dir $(DESIGN_CONFIG))hold_repair.tcl

# ----------------------------------------------------------------------------
# Register-file macros
# ----------------------------------------------------------------------------

# The macros carry their pins on M4 along one edge. Where a unit holds many,
# a wider halo and a lower fill leave the router room to reach those pins.
ifneq ($(strip $(PNR_MACROS)),)
export CORE_UTILIZATION    = 30
export ADDITIONAL_LEFS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO    = 4 4
export GDS_ALLOW_EMPTY     = fake.*
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_align.tcl
endif
