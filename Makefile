# Khondalite-GW build targets

SHELL := bash
.SHELLFLAGS := -o pipefail -c

BUILD := build

# Designs to lint, each a top of rtl/kgw.f, alone and with the checkers of rtl/kgw_chk.f bound
LINT_TOPS ?= kgw_top
DESIGN_FILES ?= rtl/kgw.f
CHECKER_FILES ?= rtl/kgw_chk.f
MACRO_FILES := rtl/kgw_macros_sim.f
MACRO_MODELS = $(shell cat $(MACRO_FILES))

VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_LINT_FLAGS := --lint-only -Wall rtl/lint_waivers.vlt
SLANG_FLAGS := -Werror

ELAB_TOP ?= kgw_top
ELAB_FILES ?= $(DESIGN_FILES)

include tools/tools.mk

.PHONY: all lint test elab coverage mutants formal model clean

all: lint test elab

# Lint every top and build with both readers, and fail at the end if any failed
lint:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	if [ -z "$(strip $(LINT_TOPS))" ]; then echo "lint: no top given in LINT_TOPS"; status=1; fi; \
	for top in $(LINT_TOPS); do \
	  for build in plain checked; do \
	    files="-f $(DESIGN_FILES)"; \
	    if [ $$build = checked ]; then files="$$files -f $(CHECKER_FILES)"; fi; \
	    echo "lint: Verilator -Wall on $$top ($$build)"; \
	    $(VERILATOR) $(VERILATOR_LINT_FLAGS) -f $(MACRO_FILES) $$files --top-module $$top \
	      2>&1 | tee $(BUILD)/lint/verilator_$${top}_$$build.log || status=1; \
	    echo "lint: slang on $$top ($$build)"; \
	    $(SLANG) $(SLANG_FLAGS) -f $(MACRO_FILES) $$files --top $$top \
	      2>&1 | tee $(BUILD)/lint/slang_$${top}_$$build.log || status=1; \
	  done; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; else echo "lint: passed"; fi; \
	exit $$status

# Every test build is instrumented for coverage, which make coverage then merges
test:
	python3 dv/run_tests.py --coverage $(TEST_ARGS)

coverage:
	python3 dv/coverage.py $(COVERAGE_ARGS)

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(ELAB_TOP) from $(ELAB_FILES)"
	@$(ELAB_CMD) 2>&1 | tee $(BUILD)/elab/$(ELAB_TOP).log; \
	status=$$?; \
	if [ $$status -ne 0 ]; then echo "elab: FAILED"; else echo "elab: passed"; fi; \
	exit $$status

# Synthesize at the slow corner and fail on negative setup slack
.PHONY: synth
synth:
	@$(SYNTH_RUN)

# Lay out each unit and prove its synthesized and routed netlists equal to the RTL
.PHONY: pnr pnr-equiv
pnr:
	@$(PNR_RUN)

pnr-equiv:
	@$(PNR_EQUIV_RUN)

# Run one top-level test and the reset check from unknown state on the netlist of make synth
.PHONY: gate gate-top gate-reset-x
gate: gate-reset-x gate-top

gate-top:
	@$(GATE_TOP_RUN)

gate-reset-x:
	@$(GATE_RESET_X_RUN)

# Run the same reset check on the RTL
.PHONY: rtl-reset-x
rtl-reset-x:
	@$(RTL_RESET_X_RUN)

# Run the drawn RTL faults of the units listed in dv/mutants/units.txt
mutants:
	python3 dv/mutants/run.py $(MUTANT_ARGS)

# Run the SymbiYosys proofs, then the same properties as assertions in simulation, and fail if either fails
formal:
	@status=0; \
	$(MAKE) -C formal || status=1; \
	$(MAKE) properties || status=1; \
	if [ $$status -ne 0 ]; then echo "formal: FAILED"; else echo "formal: passed"; fi; \
	exit $$status

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
