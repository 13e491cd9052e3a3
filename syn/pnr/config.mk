# ============================================================================
# config.mk : layout settings shared by every unit of the node
# ============================================================================

# The calling makefile sets UNIT, UNIT_TOP, UNIT_NETLIST and UNIT_SOURCES.
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = $(UNIT_TOP)
export DESIGN_NICKNAME      = $(UNIT)
export VERILOG_FILES        = $(UNIT_SOURCES)
export SYNTH_NETLIST_FILES  = $(UNIT_NETLIST)
export SDC_FILE             = $(PNR_DIR)sw_unit.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Setup and hold are timed at both corners. The slow corner also gives the
# libraries of the steps that read one corner only.
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# The crossbar and the flit buffers are wire-bound rather than cell-bound, so
# the core is sized at 40% utilization to leave room for routing.
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.55

# The crossbar has over 4,000 ports for under 1,000 um2 of cells, so its die
# is set by the pins. They take every track, and the core is sized to give
# them room.
ifeq ($(UNIT),xbar)
export CORE_UTILIZATION     = 20
export PLACE_PINS_ARGS      = -min_distance 1 -min_distance_in_tracks
endif

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(PNR_DIR)unit_report.tcl
