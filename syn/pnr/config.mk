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
export GDS_ALLOW_EMPTY = fake.*

# Macro placement
export MACRO_PLACE_HALO = 5 5
export POST_MACRO_PLACE_TCL = $(abspath $(PNR_CONFIG_DIR)/macro_tracks.tcl)

# Macro columns
# The units below have many macros whose pins lead far into the logic. Their
# macros stand in columns with a channel on every pin edge, and M5 keeps
# 1 um off each pin edge, so that every pin leaves on M4.
# CAN egress joined them when its backlog RAMs made 72 macros, whose placement
# by the macro placer left router violations on M4 and M5, and Ethernet
# ingress when the macro placer's arrangement of its meter RAMs left 6
# spacing violations on M4 at a macro's pin edge.
MACRO_COLUMN_UNITS = stats can_ingress packer buf_mgr egress_sched can_egress eth_ingress
ifneq ($(filter $(PNR_UNIT),$(MACRO_COLUMN_UNITS)),)
export MACRO_PLACEMENT_TCL = $(abspath $(PNR_CONFIG_DIR)/macro_place.tcl)
export MACRO_PIN_CLEARANCE = 1.0
endif

# Power grid
export PDN_TCL = $(abspath $(PNR_CONFIG_DIR)/pdn.tcl)

# Floorplan and placement
# The RAMs of the buffer manager and the statistics unit take most of their
# area, so these units get a larger core to leave channels between the macros.
CORE_UTILIZATION_buf_mgr = 25
CORE_UTILIZATION_stats = 25
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(PNR_UNIT)),40)
export CORE_ASPECT_RATIO = 1

# The buffer manager has 6,614 port bits, so its core stands 10 um inside
# the die and the pins reach their routes over a margin free of rows and
# straps.
CORE_MARGIN_buf_mgr = 10
export CORE_MARGIN = $(or $(CORE_MARGIN_$(PNR_UNIT)),2)
export PLACE_DENSITY = 0.55

# Pin placement
# The registers unit has 3,747 port bits, more than its die has pin places at
# every second track, so its pins take every track.
PLACE_PINS_ARGS_regs = -min_distance 1 -min_distance_in_tracks
export PLACE_PINS_ARGS = $(PLACE_PINS_ARGS_$(PNR_UNIT))

# Hold margin at the fast corner
export HOLD_SLACK_MARGIN = 10

# Sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_CONFIG_DIR)/signoff.tcl)

export NUM_CORES = 4
