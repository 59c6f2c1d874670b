# gate-level checks of the synthesized netlist (outside CI)

GATE_BUILD_DIR := $(BUILD_DIR)/gate
CFG_gate := DJ_CFG_GATE
GATE_CFG ?= DJ_CFG_GATE
GATE_TESTS ?= clean random enc_loopback
GATE_STEPS ?= synth rtl build test reset
GATE_SEED ?= 1
GATE_BUILD_JOBS ?= 2

.PHONY: gate

gate:
	@GATE_VERILATOR="$(subst --build-jobs $(TB_BUILD_JOBS),--build-jobs $(GATE_BUILD_JOBS),$(TB_VERILATOR))" \
	  GATE_TB_SOURCES="$(TB_SOURCES)" GATE_CFG=$(GATE_CFG) GATE_TESTS="$(GATE_TESTS)" GATE_SEED=$(GATE_SEED) \
	  syn/gate/gate.sh $(GATE_BUILD_DIR) $(GATE_STEPS)
