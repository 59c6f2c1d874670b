# top-level testbench: one binary per build, tests picked at run time

TB_DIR := dv/tb
TB_BUILD_DIR := $(BUILD_DIR)/tb
TB_SOURCES := $(TB_DIR)/dj_tb.vlt $(TB_DIR)/dj_tb_if.sv $(TB_DIR)/dj_tb_pkg.sv $(TB_DIR)/dj_tb_activity.sv \
  $(TB_DIR)/dj_tb_hd_monitor.sv $(TB_DIR)/dj_tb_top.sv dv/formal/dj_fv_fifo.sv dv/formal/dj_fv_jobq.sv \
  dv/formal/dj_fv_llrin.sv dv/formal/dj_fv_sched.sv dv/formal/dj_fv_out.sv dv/formal/dj_fv_tabwait.sv \
  dv/formal/dj_fv_bind.sv
TB_DEPS := $(TB_SOURCES) $(TB_DIR)/dj_tb_env.svh $(TB_DIR)/dj_tb_tests.svh $(TB_DIR)/dj_tb_enc.svh \
  $(TB_DIR)/dj_tb_enc_tests.svh $(TB_DIR)/dj_tb_tab_tests.svh $(TB_DIR)/dj_tb_landing_tests.svh \
  $(TB_DIR)/dj_tb_edge_tests.svh $(TB_DIR)/dj_tb_spec_tests.svh $(TB_DIR)/dj_tb_soak_tests.svh \
  $(TB_DIR)/dj_tb_probe_tests.svh $(TB_DIR)/dj_tb_probe_enc_tests.svh $(TB_DIR)/dj_tb_approx_tests.svh \
  $(TB_DIR)/dj_tb_race_tests.svh dv/formal/dj_fv_tabwait_ports.svh \
  $(TB_DIR)/dj_model_bridge.c $(RTL_FILES)
TB_JOBS ?= $(shell nproc)
TB_BUILD_JOBS ?= 0
TB_OUTPUT_GROUPS ?= 8

# DECLFILENAME: the package, interface and monitors share files by design
# UNUSEDSIGNAL, UNUSEDPARAM: the testbench reads only part of the package types
# VARHIDDEN: class members and task arguments reuse short names on purpose
# MULTIDRIVEN: interface fields are driven by the class that owns the port
# UNDRIVEN: class members set by other classes are not seen as driven
# BLKSEQ: testbench processes on clock edges use blocking assignments
# SYNCASYNCNET: the testbench samples rst_n on clock edges, the RTL uses it asynchronously
TB_VERILATOR_FLAGS := --timing --assert -Wall \
  -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-VARHIDDEN -Wno-MULTIDRIVEN -Wno-UNDRIVEN -Wno-BLKSEQ \
  -Wno-SYNCASYNCNET \
  --timescale 1ns/1ps --x-assign unique --x-initial unique --top-module dj_tb_top -I$(TB_DIR) \
  --output-groups $(TB_OUTPUT_GROUPS)

# OPT_FAST: the model code is compiled at -O2 instead of Verilator's -Os, which leaves the
# wide-word helpers out of line
TB_VERILATOR := verilator --binary $(TB_VERILATOR_FLAGS) --build-jobs $(TB_BUILD_JOBS) -MAKEFLAGS OPT_FAST=-O2

# The testbench builds convert first and then compile with make of their own. Under a parallel
# make that compile joins its job pool, so the object files of every build share the cores.
# Alone, it takes TB_BUILD_JOBS jobs, all cores for 0.
TB_CONVERT := verilator --cc --exe --main $(TB_VERILATOR_FLAGS)
TB_COMPILE_FLAGS = --no-print-directory -f Vdj_tb_top.mk OPT_FAST=-O2 \
  $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(if $(filter 0,$(TB_BUILD_JOBS)),$(shell nproc),$(TB_BUILD_JOBS)))

# CI: every test but the p2-only ones on the shipped build with seed 1, the datapath and corner
# tests on p2 with seed 2 and again on one of the other test builds with seed 3
TB_CI_TESTS := regs regs_ro_wo clean random b2b sq_full cq_full reject commit_busy tab_range \
  commit_invalid commit_twice zero_llr tied interleave out_stall out_stall_full reset_queued \
  reset_traffic reset_first reset_axi reset_llr reset_out et_shift small_code z_codes shortened \
  limits puncture short_long nfix_zero slots_high et_limit \
  enc_idle full_mode stats throughput throughput_full throughput_long activity activity_approx \
  enc_codes enc_loopback enc_backpressure enc_b2b enc_commit enc_r10 enc_length enc_slot enc_stray \
  enc_reset enc_reset_first enc_reset_out enc_throughput stats_sat r13 tab_traffic_enc tab_traffic_dec \
  tab_commit_bind tab_written tab_banks tab_landing edge_sq edge_cq edge_err edge_bank edge_stats \
  spec_regs spec_irq spec_reset spec_llr spec_tab_bits spec_axi_order approx_interleave approx_offsets \
  approx_ties approx_reset approx_random race_admit race_intake race_table
TB_DATAPATH_TESTS := random tied interleave full_mode zero_llr shortened puncture et_shift limits \
  small_code z_codes b2b out_stall out_stall_full reset_queued
TB_APPROX_TESTS := approx_interleave approx_offsets approx_ties approx_reset approx_random
TB_RACE_TESTS := race_admit race_intake race_table
TB_P2_ONLY_TESTS := spec_axi_map spec_axi_hold spec_stream_len spec_stream_cq spec_iter_edges \
  spec_stats_clear soak enc_length_flag enc_list_ends enc_short_punct enc_shared_slot enc_stall_beats
TB_CI_RUNS := $(foreach t,$(TB_CI_TESTS),ship/$(t)/1) \
  $(foreach t,regs clean $(TB_DATAPATH_TESTS) nfix_zero enc_codes enc_length tab_written tab_banks \
    tab_landing $(TB_P2_ONLY_TESTS) $(TB_APPROX_TESTS) $(TB_RACE_TESTS),p2/$(t)/2) \
  $(foreach t,regs clean random full_mode puncture small_code out_stall enc_codes enc_length \
    approx_interleave approx_random activity_approx,z64/$(t)/3) \
  $(foreach t,regs clean tied zero_llr et_shift z_codes out_stall_full enc_codes approx_ties \
    approx_offsets activity_approx,m4/$(t)/3) \
  $(foreach t,regs clean interleave shortened limits b2b reset_queued enc_codes approx_ties \
    approx_offsets activity_approx,m6/$(t)/3)

# every test on every build and seeds 1 to 3, outside CI
TB_MATRIX_RUNS := $(foreach b,$(BUILDS),$(foreach t,$(TB_CI_TESTS) $(TB_P2_ONLY_TESTS), \
  $(foreach s,1 2 3,$(b)/$(t)/$(s))))

# run and reported, but not failing CI, each with its reason in the README's known issues
TB_KNOWN_FAILING :=

.PHONY: tb-build test-top test-matrix tb-build-all lint-tb-build sim-speed

tb-build: $(TB_BUILD_DIR)/$(or $(BUILD),ship)/dj_tb

$(TB_BUILD_DIR)/%/dj_tb: $(TB_DEPS)
	@mkdir -p $(TB_BUILD_DIR)/$*
	@if $(TB_CONVERT) +define+$(CFG_$*) -Mdir $(TB_BUILD_DIR)/$*/obj -o ../dj_tb \
	    $(RTL_FILES) $(TB_SOURCES) $(TB_DIR)/dj_model_bridge.c > $(TB_BUILD_DIR)/$*/build.log 2>&1 \
	  && $(MAKE) -C $(TB_BUILD_DIR)/$*/obj $(TB_COMPILE_FLAGS) >> $(TB_BUILD_DIR)/$*/build.log 2>&1; \
	then echo "CHECK tb-build-$* PASS"; \
	else echo "CHECK tb-build-$* FAIL"; grep -E '%(Error|Warning)' $(TB_BUILD_DIR)/$*/build.log | head -30; \
	  rm -f $@; exit 1; fi

TB_BINARIES := $(foreach b,$(BUILDS),$(TB_BUILD_DIR)/$(b)/dj_tb)

tb-build-all:
	@$(MAKE) --no-print-directory -j$(TB_BUILD_POOL) $(TB_BINARIES)

# Lint, the testbench builds and the coverage build share one job pool. The coverage build goes
# first and the other builds next, because they take longest.
lint-tb-build:
	@$(MAKE) --no-print-directory -k -j$(TB_BUILD_POOL) coverage-build $(TB_BINARIES) $(LINT_CHECKS)

SPEED_TEST ?= random
SPEED_SEED ?= 1

# simulated cycles per second of wall time, one fixed test on the shipped build
sim-speed: $(TB_BUILD_DIR)/ship/dj_tb
	@start=$$(date +%s.%N); \
	$(TB_DIR)/run.sh $(TB_BUILD_DIR) ship $(SPEED_TEST) $(SPEED_SEED) | grep '^TEST'; status=$${PIPESTATUS[0]}; \
	end=$$(date +%s.%N); \
	cycles=$$(sed -n 's/^STATS .* cycles \([0-9]*\) .*/\1/p' $(TB_BUILD_DIR)/logs/ship-$(SPEED_TEST)-$(SPEED_SEED).log); \
	if [ $$status -ne 0 ] || [ -z "$$cycles" ]; then echo "sim-speed: no cycle count, the test failed"; exit 1; fi; \
	awk -v cycles=$$cycles -v start=$$start -v end=$$end 'BEGIN { \
	  printf "sim-speed ship/$(SPEED_TEST) seed $(SPEED_SEED): %d cycles in %.2f s, %.0f cycles/s\n", \
	    cycles, end - start, cycles / (end - start) }'

# Runs a list of build/test/seed words and counts the verdicts. A known failing test reports
# KNOWN-FAIL in place of FAIL, so that no check line of CI counts it.
define tb_run_list
	@echo $(1) | tr ' ' '\n' | tr '/' ' ' | xargs -P $(TB_JOBS) -L 1 $(TB_DIR)/run.sh $(TB_BUILD_DIR) \
	  | awk -v known=" $(TB_KNOWN_FAILING) " '$$1 == "TEST" && $$3 == "FAIL" { \
	      split($$2, run, "/"); if (index(known, " " run[2] " ")) $$3 = "KNOWN-FAIL" } { print; fflush() }' \
	  | tee $(2)
	@pass=0; fail=0; waived=0; skipped=0; \
	while read -r word name verdict rest; do \
	  [ "$$word" = TEST ] || continue; \
	  if [ "$$verdict" = PASS ]; then pass=$$((pass + 1)); \
	  elif [ "$$verdict" = KNOWN-FAIL ]; then waived=$$((waived + 1)); \
	  elif [ "$$verdict" = SKIP ]; then skipped=$$((skipped + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done < $(2); \
	echo "$$pass passed, $$fail failed ($$waived known failing, $$skipped skipped as not applying to the build)"; \
	[ $$fail -eq 0 ]
endef

test-top:
	@$(MAKE) --no-print-directory -k tb-build-all || true
	$(call tb_run_list,$(TB_CI_RUNS),$(TB_BUILD_DIR)/results.txt)

test-matrix:
	@$(MAKE) --no-print-directory -k tb-build-all || true
	$(call tb_run_list,$(TB_MATRIX_RUNS),$(TB_BUILD_DIR)/matrix.txt)
