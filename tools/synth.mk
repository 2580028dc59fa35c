# Synthesis at the slow corner

SYNTH_TOP ?= kgw_top
SYNTH_FILES ?= rtl/kgw.f
SYNTH_SDC ?= syn/constraints.sdc
SYNTH_RESET ?= rst_n
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_THREADS ?= $(shell nproc)
# Hierarchy kept for the report by unit, such as "-all -across"; empty for a flat run
SYNTH_KEEP ?=
# Stage folder and word-level reference for the equivalence check; empty for neither
SYNTH_STAGES ?=
SYNTH_REFERENCE ?=
# Leave negative setup slack to layout, for a unit that make pnr lays out
SYNTH_SLACK_AFTER_LAYOUT ?=

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF_DIR = $(ASAP7_DIR)/lef

# RVT cells at the slow corner, then the macros
SYNTH_CELL_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS = \
	fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
	fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
	fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_LEFS = \
	$(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef \
	$(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach macro,$(SYNTH_MACROS),$(ASAP7_LEF_DIR)/$(macro).lef)

# Same cells as the layout platform leaves out
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Run synthesis, then fail on a missing report or negative setup slack
SYNTH_RUN = \
	set -o pipefail; \
	test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 2; }; \
	mkdir -p $(SYNTH_DIR); \
	rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/netlist.v; \
	$(SYNTH_CMD) tools/synth.tcl \
	  top $(SYNTH_TOP) files $(SYNTH_FILES) sdc $(SYNTH_SDC) reset $(SYNTH_RESET) out $(SYNTH_DIR) \
	  threads $(SYNTH_THREADS) keep "$(SYNTH_KEEP)" \
	  stages "$(SYNTH_STAGES)" reference "$(SYNTH_REFERENCE)" \
	  libs "$(SYNTH_LIBS)" lefs "$(SYNTH_LEFS)" dont_use "$(SYNTH_DONT_USE)" \
	  2>&1 | tee $(SYNTH_DIR)/synth.log; \
	status=$$?; \
	if [ $$status -ne 0 ]; then echo "synth: synthesis exited with $$status"; exit 1; fi; \
	if [ -n "$(strip $(SYNTH_KEEP))" ]; then python3 tools/synth_units.py $(SYNTH_DIR) || exit 1; fi; \
	python3 tools/synth_check.py $(if $(SYNTH_SLACK_AFTER_LAYOUT),--slack-after-layout) $(SYNTH_DIR)
