# Darjeeling-LDPC build and test entry points

SHELL := /bin/bash
export TMPDIR := /tmp

# NumPy's OpenBLAS would start a busy-waiting thread per core in every model process, and
# eight tests at once then fight over the cores
export OPENBLAS_NUM_THREADS := 1

BUILD_DIR ?= build
BUILDS := ship p2 z64 m4 m6
CFG_ship := DJ_CFG_SHIP
CFG_p2 := DJ_CFG_P2
CFG_z64 := DJ_CFG_Z64
CFG_m4 := DJ_CFG_M4
CFG_m6 := DJ_CFG_M6

RTL_FILES := $(shell cat rtl/dj_ldpc.f)
LINT_TOP := dv/lint/dj_build_top.sv
PYTHON ?= python3

# SYNCASYNCNET: assertions sample rst_ni in disable iff, and dj_regs gates its ready outputs
# with the synchronized reset so that nothing is ready while the block is in reset
VERILATOR_LINT := verilator --lint-only -Wall -Wno-SYNCASYNCNET --top-module dj_build_top

.PHONY: all lint elab test test-shift test-ram test-model accuracy cases syn-part mutants mutants-ci clean

all: lint elab test

# jobs that fit both the cores and the available memory, given the peak of one job in MB
jobs_within = $(shell awk -v need=$(1) -v cores=$$(nproc) '/^MemAvailable/ { \
  n = int($$2 / 1024 / need); if (n > cores) n = cores; if (n < 1) n = 1; print n }' /proc/meminfo)

# A Verilator conversion peaks near 1.5 GB. The testbench builds compile their object files as
# jobs of the same pool, each below 1.2 GB on p2 and larger on the 4-partition builds.
LINT_JOBS ?= $(call jobs_within,1500)
TB_BUILD_POOL ?= $(call jobs_within,2000)
LINT_CHECKS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint:
	@$(MAKE) --no-print-directory -k -j$(LINT_JOBS) $(LINT_CHECKS)

lint-verilator-%:
	@if $(VERILATOR_LINT) +define+DJ_BUILD_CFG=$(CFG_$*) $(RTL_FILES) $(LINT_TOP) > $(BUILD_DIR)/$@.log 2>&1; \
	then echo "CHECK $@ PASS"; \
	else printf 'CHECK %s FAIL\n%s\n' $@ "$$(head -40 $(BUILD_DIR)/$@.log)"; exit 1; fi

lint-slang-%:
	@if slang --top dj_build_top -DDJ_BUILD_CFG=$(CFG_$*) $(RTL_FILES) $(LINT_TOP) > $(BUILD_DIR)/$@.log 2>&1 \
	   && ! grep -q "warning:" $(BUILD_DIR)/$@.log; \
	then echo "CHECK $@ PASS"; \
	else printf 'CHECK %s FAIL\n%s\n' $@ "$$(head -40 $(BUILD_DIR)/$@.log)"; exit 1; fi

# The runs are stopped with the recipe, because background jobs ignore SIGINT and would
# otherwise outlive it and write into the folders of the next run.
elab:
	@pids=; trap 'kill $$pids 2> /dev/null; exit 1' INT TERM HUP; \
	for pair in $(foreach b,$(BUILDS),$(b):$(CFG_$(b))); do \
	  b=$${pair%%:*}; cfg=$${pair#*:}; \
	  syn/elab.sh $(BUILD_DIR)/elab/$$b $$cfg > $(BUILD_DIR)/elab-$$b.log 2>&1 & \
	  eval pid_$$b=$$!; pids="$$pids $$!"; \
	done; \
	fail=0; for b in $(BUILDS); do \
	  if wait $$(eval echo \$$pid_$$b); then echo "CHECK elab-$$b PASS"; \
	  else echo "CHECK elab-$$b FAIL"; tail -40 $(BUILD_DIR)/elab-$$b.log; fail=1; fi; \
	done; exit $$fail

test: test-shift test-ram test-model test-top

test-shift:
	@dv/unit/shift/run.sh $(BUILD_DIR)/shift

test-ram:
	@dv/unit/ram/run.sh $(BUILD_DIR)/ram

test-model:
	@if $(PYTHON) dv/model/selftest.py > $(BUILD_DIR)/model-selftest.log 2>&1; \
	then echo "CHECK model-selftest PASS"; \
	else echo "CHECK model-selftest FAIL"; tail -40 $(BUILD_DIR)/model-selftest.log; exit 1; fi

accuracy:
	$(PYTHON) dv/model/dj_accuracy.py --jobs $$(nproc)

cases:
	$(PYTHON) dv/model/dj_codes.py --out dv/tests/cases

syn-part:
	syn/syn_part.sh $(BUILD_DIR)/syn-part

mutants:
	dv/mutants/run.sh $(BUILD_DIR)/mutants all

mutants-ci:
	@dv/mutants/run.sh $(BUILD_DIR)/mutants ci

clean:
	rm -rf $(BUILD_DIR)

$(shell mkdir -p $(BUILD_DIR))

include dv/tb/tb.mk
include syn/syn.mk
include syn/gate/gate.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include syn/pnr/pnr.mk
