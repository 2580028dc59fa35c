# Tool commands for the build

# Synthesis, simulator, router and equivalence checker
SYNTH_CMD ?= gatesyn
SIM_CMD ?= poppy sim
ROUTER_CMD ?= laypnr
EQUIV_CMD ?= eqcheck

# Elaboration check: chip rules, no latches, loops, undriven or multiply driven nets.
# The macro simulation models are read as trusted files so that the wrappers' macros resolve.
ELAB_CMD = $(SYNTH_CMD) lint --top $(ELAB_TOP) --rules chip --no-latches \
	$(addprefix --ours ,$(MACRO_MODELS)) -f $(ELAB_FILES)

# Synthesis flow
include tools/synth.mk

# Concurrent assertions of the proved properties, run in the four-state simulator on the unit testbenches.
# UNIT:MODULE starts every instance of MODULE from random two-state values instead of X.
PROPERTY_UNITS ?= frer buf_mgr egress_sched can_egress packer:kgw_packer
PROPERTY_RUN = python3 tools/sim_properties.py --sim "$(SIM_CMD)" $(PROPERTY_UNITS)

.PHONY: properties
properties:
	@$(PROPERTY_RUN)

# Layout and equivalence
include tools/pnr.mk

# Gate-level simulation
include tools/gatesim.mk
