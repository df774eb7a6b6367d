# COVERAGE
# make coverage runs make test in its own build folder with every Verilator
# bench built with coverage points, merges the data files of all runs and
# reports line and branch coverage of rtl/ per unit. The test results count as
# in make test, so a failed test fails the target too.
COV_DIR := $(BUILD)/cov
COV_DAT_DIR := $(COV_DIR)/dat
COV_FLAGS ?= --coverage-line --coverage-user
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TEST_JOBS ?= $(TEST_JOBS)
VERILATOR_COVERAGE ?= verilator_coverage

# Bench folders that must have left data files, as name prefixes. Every bench
# built for the run must have left one as well.
COV_UNIT_BENCHES := common qos-p4 qos-p3rt qos-refresh sched port-obj_ mapq- mapq-rdret regs-obj_ \
	regs-fsw dev tb-p4 tb-p3rt

# Every top-level run that is not a known issue must leave its data file.
COV_TOP_RUNS := $(foreach e,$(TB_ENTRIES),$(foreach s,$(call TB_SEEDS,$(word 1,$(subst :, ,$(e))),$(word 2,$(subst :, ,$(e)))),\
	$(if $(filter $(call TB_TARGET,$(word 1,$(subst :, ,$(e))),$(word 2,$(subst :, ,$(e)))),$(KNOWN_FAILS)),,\
	tb-$(word 2,$(subst :, ,$(e))).test=$(word 1,$(subst :, ,$(e))).seed=$(s)))) \
	$(foreach e,$(TB_PERF_ENTRIES),tb-p4.test=$(word 1,$(subst :, ,$(e))).seed=$(word 2,$(subst :, ,$(e)))) \
	$(foreach e,$(TB_PERF_P3RT_ENTRIES),tb-p3rt.test=$(word 1,$(subst :, ,$(e))).seed=$(word 2,$(subst :, ,$(e))))

.PHONY: coverage coverage-report

coverage:
	@rm -rf $(COV_DAT_DIR)
	@mkdir -p $(COV_DAT_DIR)
	@date +%s > $(COV_DIR)/start
	@FY_COV_DAT_DIR=$(COV_DAT_DIR) FY_COV_BUILD=$(COV_DIR) FY_COV_FLAGS="$(COV_FLAGS)" \
	  $(MAKE) --no-print-directory test BUILD=$(COV_DIR) TEST_JOBS=$(COV_TEST_JOBS) \
	    VERILATOR=$(abspath dv/coverage/verilator-cov); \
	status=$$?; \
	echo "test run with coverage (s): $$(( $$(date +%s) - $$(cat $(COV_DIR)/start) ))"; \
	mkdir -p $(TEST_DIR); cp $(COV_DIR)/test/summary.txt $(TEST_DIR)/summary.txt 2>/dev/null; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# Merge and report only, from the data files of the last coverage run
coverage-report:
	@printf '%s\n' $(COV_TOP_RUNS) > $(COV_DIR)/expected_runs.txt
	@printf '%s\n' $(COV_UNIT_BENCHES) > $(COV_DIR)/expected_benches.txt
	@ls $(COV_DAT_DIR)/*.dat > /dev/null 2>&1 || { echo "coverage: no data files in $(COV_DAT_DIR)"; exit 1; }
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DAT_DIR)/*.dat
	$(VERILATOR_COVERAGE) --write-info $(COV_DIR)/coverage.info $(COV_DIR)/merged.dat
	@rm -rf $(COV_DIR)/annotate
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	python3 dv/coverage/report.py --merged $(COV_DIR)/merged.dat --dat-dir $(COV_DAT_DIR) \
	  --exclusions $(COV_EXCLUSIONS) --expected-runs $(COV_DIR)/expected_runs.txt \
	  --expected-benches $(COV_DIR)/expected_benches.txt --out $(COV_DIR)/summary.txt
