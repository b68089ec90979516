# Layout of the top of Slamet-DDRC on ASAP7 with the units as blocks, read by
# the OpenROAD flow's Makefile. TOP_NETLIST names the netlist of the top with
# the units as black boxes, TOP_PLAN the folder of syn/top/floorplan.py, and
# UNIT_LEFS, UNIT_WC_LIBS, UNIT_BC_LIBS and UNIT_GDS the units' abstracts,
# timing models and layouts.

TOP_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
SYN_DIR := $(patsubst %/,%,$(dir $(TOP_DIR)))

export PLATFORM            = asap7
export DESIGN_NAME         = sl_ddrc
export DESIGN_NICKNAME     = sl_ddrc
export SYNTH_NETLIST_FILES = $(TOP_NETLIST)
export SDC_FILE            = $(SYN_DIR)/sl_ddrc.sdc

# Corners: setup and hold at WC and BC, both timed through the whole flow
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(UNIT_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(UNIT_BC_LIBS)

# Units as blocks
export ADDITIONAL_LEFS = $(UNIT_LEFS)
export ADDITIONAL_GDS  = $(UNIT_GDS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and block placement of the plan
include $(TOP_PLAN)/floorplan.mk
export MACRO_PLACEMENT_TCL = $(TOP_PLAN)/place_units.tcl
export MACRO_PLACE_HALO    = 4 4
export MACRO_ROWS_HALO_X   = 2
export MACRO_ROWS_HALO_Y   = 2
# The top's own cells take under 1% of the channels, and the placer fills
# the room up to the target density with stand-in cells, so a low target
# keeps their number down.
export PLACE_DENSITY      ?= 0.05
export PDN_TCL             = $(TOP_DIR)/pdn.tcl

# Global placement is by wire length alone, and repair follows it, because
# timing- and routability-driven placement took far longer on the long nets
# between the blocks.
export GPL_TIMING_DRIVEN     ?= 0
export GPL_ROUTABILITY_DRIVEN ?= 0

# The abstracts block M1 to M7 over each unit, so the nets between the units
# also take M8 and M9 over them.
export MAX_ROUTING_LAYER = M9
override export SET_RC_TCL = $(TOP_DIR)/set_rc.tcl
export FASTROUTE_TCL = $(TOP_DIR)/fastroute.tcl

# Top pins on the same layers as the unit pins
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Per-corner figures after the final extraction
export POST_FINAL_REPORT_TCL = $(TOP_DIR)/figures.tcl
