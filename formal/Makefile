# Formal proofs, one SymbiYosys job per unit

SBY ?= sby
BUILD_ROOT ?= $(abspath ../build)

CELL_FABRIC_TASKS := ownership tracking bound reach

.PHONY: all cell_fabric clean

all: cell_fabric

cell_fabric: $(addprefix cell_fabric.,$(CELL_FABRIC_TASKS))

# Run one task and accept only a proof, a passed bounded check or every cover reached
cell_fabric.%:
	@mkdir -p $(BUILD_ROOT)/cell_fabric/formal
	@echo "formal: cell_fabric $* started"
	@cd cell_fabric && $(SBY) -f -d $(BUILD_ROOT)/cell_fabric/formal/$* cell_fabric.sby $* \
		> $(BUILD_ROOT)/cell_fabric/formal/$*.log 2>&1; \
	status=$$?; \
	grep -E "summary|DONE" $(BUILD_ROOT)/cell_fabric/formal/$*.log | sed 's/^SBY [0-9:]* \[[^]]*\] /  /'; \
	if [ $$status -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" $(BUILD_ROOT)/cell_fabric/formal/$*.log; then \
		echo "formal: cell_fabric $* FAILED"; exit 1; \
	fi; \
	echo "formal: cell_fabric $* passed"

clean:
	rm -rf $(BUILD_ROOT)/cell_fabric/formal
