# ============================================================================
# axi_config.mk : layout settings shared by every unit of the AXI5 NI
# ============================================================================

# The node's settings hold here too, with the constraints and the
# register-file macros of the AXI5 network interface added.
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

export SDC_FILE             = $(PNR_DIR)sw_axi_unit.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# The data buffers sit on 1R1W register files of 128 x 64 bits. Their
# liberty joins both corners through ADDITIONAL_LIBS. They have no layout of
# their own in the platform, so the GDS merge leaves them as empty cells.
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY      = fake.*

# The die is sized from the standard cells alone, so the utilization is
# lowered to leave room for the macros. The macros are placed by the script
# named below, because the router left shorts at the pins of macros that the
# flow's macro placer had put close to an M5 track.
export CORE_UTILIZATION     = 30
export MACRO_PLACE_HALO     = 2 2
export MACRO_PLACEMENT_TCL  = $(PNR_DIR)axi_macros.tcl

# ----------------------------------------------------------------------------
# Repair
# ----------------------------------------------------------------------------
# The units' inputs arrive 40 ps after a clock edge that reaches their
# registers through a tree of up to 300 ps, so the hold repair pads thousands
# of input paths, and the padding and the routed wires take setup slack after
# the setup repair has run. Setup repair therefore aims 50 ps past zero. The
# sign-off limit stays zero slack.
export SETUP_SLACK_MARGIN   = 50

# ----------------------------------------------------------------------------
# Node port
# ----------------------------------------------------------------------------
# The node port is a multiplexer of about 1,900 cells between 2,166 port
# bits, so its die is set by the pins, as for the crossbar. Against the
# 25 fF load at 10%, vias to pins along the die's edge broke the cut
# spacing rule.
ifeq ($(UNIT),axi_port)
export CORE_UTILIZATION     = 6
export PLACE_PINS_ARGS      = -min_distance 1 -min_distance_in_tracks
endif
