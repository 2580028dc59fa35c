# Khondalite-GW layout on ASAP7

# Unit under layout
# PNR_UNIT, PNR_TOP, PNR_NETLIST and PNR_MACROS are given by the make pnr target.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export FLOW_VARIANT = base

PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Netlist and constraints from synthesis
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(abspath $(PNR_CONFIG_DIR)/constraints.sdc)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
# The buffer manager's RAMs take most of its area, so it gets a larger core to
# leave channels between the macros and their halos for the router.
CORE_UTILIZATION_buf_mgr = 30
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(PNR_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Hold margin at the fast corner
export HOLD_SLACK_MARGIN = 10

# Sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_CONFIG_DIR)/signoff.tcl)

export NUM_CORES = 4
