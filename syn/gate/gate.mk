# gate-level checks of the synthesized netlist (outside CI)

GATE_BUILD_DIR := $(BUILD_DIR)/gate
GATE_CFG ?= DJ_CFG_P2
GATE_TEST ?= clean
GATE_SEED ?= 1
GATE_BUILD_JOBS ?= 2

.PHONY: gate

gate:
	@GATE_VERILATOR="$(subst --build-jobs $(TB_BUILD_JOBS),--build-jobs $(GATE_BUILD_JOBS),$(TB_VERILATOR))" \
	  GATE_TB_SOURCES="$(TB_SOURCES)" GATE_CFG=$(GATE_CFG) GATE_TEST=$(GATE_TEST) GATE_SEED=$(GATE_SEED) \
	  syn/gate/gate.sh $(GATE_BUILD_DIR)
