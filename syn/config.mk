# DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_HOME come from the caller
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export SDC_FILE = $(SYN_DIR)kntb.sdc

# the period is set through a Tcl variable, which the flow's own reading of the SDC misses
export ABC_CLOCK_PERIOD_IN_PS = 1739

# macros of the RAM wrapper
MACRO_NAMES := $(basename $(notdir $(wildcard $(SYN_DIR)../rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*
# a narrower channel between two register-file macros left the router with spacing faults
export MACRO_PLACE_HALO = $(or $($(DESIGN_NAME)_MACRO_HALO),5 5)
# rows end this far beside a macro, 2 um unless the unit list gives more
export MACRO_ROWS_HALO_X = $(or $($(DESIGN_NAME)_ROWS_HALO),2)

# setup is repaired at the slow corner and both corners are timed
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan, with the utilization of a unit from the unit list where it has one
include $(SYN_DIR)units.mk
export CORE_UTILIZATION ?= $(or $($(DESIGN_NAME)_UTILIZATION),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# the slice units have thousands of ports, which take every track of the die edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# hold is repaired on estimated wires, so the margin covers what extraction adds
export HOLD_SLACK_MARGIN = 40
export SETUP_SLACK_MARGIN = 0

export PRE_CTS_TCL = $(SYN_DIR)reset_timing.tcl

# timing is repaired after global routing, once the port delays follow the clock tree
export SKIP_CTS_REPAIR_TIMING = 1
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)pre_global_route.tcl

# per-corner figures and the routing checks for the result table
export POST_FINAL_REPORT_TCL = $(SYN_DIR)layout_report.tcl
