# Layout of each unit, with the equivalence of its netlists

PNR_UNITS ?= cell_fabric frer stats time_base buf_mgr regs host_port unpacker packer can_ingress eth_ingress egress_sched can_egress
PNR_THREADS ?= 4
PNR_DIR ?= $(BUILD)/pnr
# Steps of tools/pnr_unit.sh to run, all of them when empty
PNR_STEPS ?=
# Wall time in seconds that laypnr's detailed route may spend on new starts
# while they still lower the violation count; without it the route ends
# after four rounds that gain nothing
PNR_ROUTE_TIME ?= 1500

# Lay out one unit after another, then list every step and fail if any failed
PNR_RUN = \
	status=0; \
	test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 2; }; \
	for unit in $(PNR_UNITS); do \
	  ROUTER_CMD="$(ROUTER_CMD)" EQUIV_CMD="$(EQUIV_CMD)" ROUTE_TIME="$(PNR_ROUTE_TIME)" \
	    tools/pnr_unit.sh $$unit $(PNR_DIR) $(PNR_THREADS) $(PNR_STEPS) || status=1; \
	done; \
	echo "pnr: summary"; \
	for unit in $(PNR_UNITS); do \
	  if [ -f $(PNR_DIR)/$$unit/status.txt ]; then sed "s/^/pnr: $$unit: /" $(PNR_DIR)/$$unit/status.txt; \
	  else echo "pnr: $$unit: no status"; status=1; fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED"; else echo "pnr: passed"; fi; \
	exit $$status

# Equivalence of the synthesized and routed netlists of the units already laid out
PNR_EQUIV_RUN = $(MAKE) --no-print-directory pnr PNR_STEPS="equiv-synth equiv-routed"
