# Layout settings for every unit run: the make target sets PNR_TOP,
# PNR_NETLIST and PNR_MACROS and calls the flow with this file.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(abspath $(SYN_DIR)mk_engine.sdc)

# Two corners, every step and report at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the unit, by name
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement. The units have thousands of ports, so the die is
# sized for pins on every track rather than for cell area.
export CORE_UTILIZATION ?= 30
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The margin keeps hold met at the fast corner after extraction
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0

# Sign-off figures read by the report script
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)signoff.tcl)
