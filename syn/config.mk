# Layout of one unit of Slamet-DDRC on ASAP7, read by the OpenROAD flow's
# Makefile. UNIT names the unit's module and PNR_NETLIST its netlist.

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

UNIT ?= sl_init

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(SYN_DIR)/sl_ddrc.sdc

# Corners: setup and hold at WC and BC, both timed through the whole flow
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind sl_ram_1r1w
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# A unit has thousands of ports for its size, so they take every track of two
# layers each way
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The scheduler's hold repair after global routing ends within a picosecond of
# zero, and detailed routing took one output below it, so we repair its hold
# to 10 ps.
ifeq ($(UNIT),sl_sched)
export HOLD_SLACK_MARGIN = 10
endif

# The scheduler's row payload is gated by the row command, which arrives late
# from rh_agg_row. We place its pins beside the command's (sl_sched_pins.tcl)
# and repair setup to a 20 ps margin, because the command's own outputs end
# less than 40 ps above zero.
ifeq ($(UNIT),sl_sched)
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/sl_sched_pins.tcl
export SETUP_SLACK_MARGIN   = 20
endif

# Per-corner figures after the final extraction
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_figures.tcl
