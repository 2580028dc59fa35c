# Formal proofs, one SymbiYosys job per unit

SBY ?= sby
BUILD_ROOT ?= $(abspath ../build)

CELL_FABRIC_TASKS := ownership tracking bound reach
FRER_TASKS := once reach
BUF_MGR_TASKS := free_list admission ownership reach
EGRESS_SCHED_TASKS := express hold hold_short reach hold_reach
CAN_EGRESS_TASKS := order offer giveback reach backlog backlog_reach tree8 tree16 tree_reach

UNITS := cell_fabric frer buf_mgr egress_sched can_egress
JOBS := $(addprefix cell_fabric.,$(CELL_FABRIC_TASKS)) \
	$(addprefix frer.,$(FRER_TASKS)) \
	$(addprefix buf_mgr.,$(BUF_MGR_TASKS)) \
	$(addprefix egress_sched.,$(EGRESS_SCHED_TASKS)) \
	$(addprefix can_egress.,$(CAN_EGRESS_TASKS))

.PHONY: all $(UNITS) $(JOBS) clean

all: $(UNITS)

cell_fabric: $(addprefix cell_fabric.,$(CELL_FABRIC_TASKS))
frer: $(addprefix frer.,$(FRER_TASKS))
buf_mgr: $(addprefix buf_mgr.,$(BUF_MGR_TASKS))
egress_sched: $(addprefix egress_sched.,$(EGRESS_SCHED_TASKS))
can_egress: $(addprefix can_egress.,$(CAN_EGRESS_TASKS))

# Run one task and accept only a proof, a passed bounded check or every cover reached
$(JOBS):
	@unit=$(word 1,$(subst ., ,$@)); task=$(word 2,$(subst ., ,$@)); \
	out=$(BUILD_ROOT)/$$unit/formal; \
	mkdir -p $$out; \
	echo "formal: $$unit $$task started"; \
	cd $$unit && $(SBY) -f -d $$out/$$task $$unit.sby $$task > $$out/$$task.log 2>&1; \
	status=$$?; \
	grep -E "summary|DONE" $$out/$$task.log | sed 's/^SBY [0-9:]* \[[^]]*\] /  /'; \
	if [ $$status -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" $$out/$$task.log; then \
		echo "formal: $$unit $$task FAILED"; exit 1; \
	fi; \
	echo "formal: $$unit $$task passed"

clean:
	rm -rf $(addsuffix /formal,$(addprefix $(BUILD_ROOT)/,$(UNITS)))
