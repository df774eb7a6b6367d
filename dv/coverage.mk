# COVERAGE
# With COVERAGE=1 every target builds in build/cov, every Verilator bench is
# built with coverage points through dv/coverage/verilator-cov, and each run
# writes its own data file. make test then starts from an empty data folder.
# coverage-report merges the data files of the last such run and reports line
# and branch coverage of rtl/ per unit and the hits of every cover point.
# make coverage is make test COVERAGE=1 followed by coverage-report. The test
# results count as in make test, so a failed test fails it too.
COV_DAT_DIR := $(COV_DIR)/dat
COV_FLAGS ?= --coverage-line --coverage-user
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_PLAN := doc/verification.rst
COV_TEST_JOBS ?= $(TEST_JOBS)
VERILATOR_COVERAGE ?= verilator_coverage

ifeq ($(COVERAGE),1)
VERILATOR := $(abspath dv/coverage/verilator-cov) $(VERILATOR_OUTPUT)
export FY_COV_DAT_DIR := $(abspath $(COV_DAT_DIR))
export FY_COV_BUILD := $(COV_DIR)
export FY_COV_FLAGS := $(COV_FLAGS)
test: coverage-data-reset
endif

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

.PHONY: coverage coverage-report coverage-data-reset

coverage-data-reset:
	@rm -rf $(COV_DAT_DIR)
	@mkdir -p $(COV_DAT_DIR)

coverage:
	@mkdir -p $(COV_DIR)
	@date +%s > $(COV_DIR)/start
	@$(MAKE) --no-print-directory test COVERAGE=1 TEST_JOBS=$(COV_TEST_JOBS); \
	status=$$?; \
	echo "test run with coverage (s): $$(( $$(date +%s) - $$(cat $(COV_DIR)/start) ))"; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# Merge and report only, from the data files of the last coverage run
coverage-report:
	@mkdir -p $(COV_DIR)
	@printf '%s\n' $(COV_TOP_RUNS) > $(COV_DIR)/expected_runs.txt
	@printf '%s\n' $(COV_UNIT_BENCHES) > $(COV_DIR)/expected_benches.txt
	@ls $(COV_DAT_DIR)/*.dat > /dev/null 2>&1 || { echo "coverage: no data files in $(COV_DAT_DIR)"; exit 1; }
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DAT_DIR)/*.dat
	$(VERILATOR_COVERAGE) --write-info $(COV_DIR)/coverage.info $(COV_DIR)/merged.dat
	@rm -rf $(COV_DIR)/annotate
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	python3 dv/coverage/report.py --merged $(COV_DIR)/merged.dat --dat-dir $(COV_DAT_DIR) \
	  --built-benches $(COV_DIR)/benches.txt --plan $(COV_PLAN) \
	  --exclusions $(COV_EXCLUSIONS) --expected-runs $(COV_DIR)/expected_runs.txt \
	  --expected-benches $(COV_DIR)/expected_benches.txt --out $(COV_DIR)/summary.txt
