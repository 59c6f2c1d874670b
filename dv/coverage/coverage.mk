# line and user coverage of the shipped build over the CI tests that run on it

COV_DIR := $(BUILD_DIR)/coverage
COV_TB_DIR := $(COV_DIR)/tb
COV_BINARY := $(COV_TB_DIR)/ship/dj_tb_cov
COV_WRAPPER := $(COV_TB_DIR)/ship/dj_tb
COV_SOURCES := dv/coverage/dj_cov.vlt $(RTL_FILES) $(TB_SOURCES) dv/coverage/dj_tb_cover.sv
# a known failing test stops before its end, so it adds no data and is left out
COV_RUNS := $(filter-out $(foreach t,$(TB_KNOWN_FAILING),ship/$(t)/%),$(filter ship/%,$(TB_CI_RUNS)))

# Toggle coverage is left out, because the target is lines and branches and toggle points on the
# wide lane vectors would slow every test.
COV_CONVERT := $(TB_CONVERT) --coverage-line --coverage-user

.PHONY: coverage coverage-build

coverage-build: $(COV_WRAPPER)

$(COV_BINARY): $(TB_DEPS) dv/coverage/dj_cov.vlt dv/coverage/dj_tb_cover.sv
	@mkdir -p $(COV_TB_DIR)/ship
	@start=$$(date +%s); \
	if $(COV_CONVERT) +define+DJ_CFG_SHIP -Mdir $(COV_TB_DIR)/ship/obj -o ../dj_tb_cov \
	    $(COV_SOURCES) $(TB_DIR)/dj_model_bridge.c > $(COV_TB_DIR)/ship/build.log 2>&1 \
	  && $(MAKE) -C $(COV_TB_DIR)/ship/obj $(TB_COMPILE_FLAGS) >> $(COV_TB_DIR)/ship/build.log 2>&1; \
	then echo "CHECK coverage-build PASS ($$(( $$(date +%s) - start )) s)"; \
	else echo "CHECK coverage-build FAIL"; grep -E '%(Error|Warning)' $(COV_TB_DIR)/ship/build.log | head -30; \
	  rm -f $@; exit 1; fi

# dv/tb/run.sh starts the wrapper, which names the data file after the test and seed
$(COV_WRAPPER): dv/coverage/dj_tb_wrap.sh $(COV_BINARY)
	@cp dv/coverage/dj_tb_wrap.sh $@
	@chmod +x $@

coverage: $(COV_WRAPPER)
	@rm -rf $(COV_TB_DIR)/data $(COV_TB_DIR)/logs
	@mkdir -p $(COV_TB_DIR)/data
	@start=$$(date +%s); \
	echo $(COV_RUNS) | tr ' ' '\n' | tr '/' ' ' | xargs -P $(TB_JOBS) -L 1 $(TB_DIR)/run.sh $(COV_TB_DIR) \
	  > $(COV_DIR)/results.txt; \
	echo "coverage runs: $(words $(COV_RUNS)) tests in $$(( $$(date +%s) - start )) s"
	@$(PYTHON) dv/coverage/report.py --results $(COV_DIR)/results.txt --data $(COV_TB_DIR)/data \
	  --runs "$(COV_RUNS)" --exclusions dv/coverage/exclusions.txt --points dv/coverage/dj_tb_cover.sv \
	  --out $(COV_DIR)
