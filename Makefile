VARIANTS := p4 p3rt
JOBS ?= 2
# COVERAGE=1 builds every Verilator bench with coverage points, all under
# build/cov, and every run leaves a data file there (see dv/coverage.mk).
COVERAGE ?= 0
COV_DIR := build/cov
BUILD := $(if $(filter 1,$(COVERAGE)),$(COV_DIR),build)
TEST_DIR := $(BUILD)/test
TEST_RESULTS := $(TEST_DIR)/results.txt

UNIT_TESTS := unit-common unit-dev unit-qos unit-refresh unit-sched unit-port unit-mapq unit-rdret unit-regs unit-fsw tb-selftest
TOP_TESTS :=

# Verilator compiles each C++ file of its output on its own instead of in
# groups, so a mutant copy recompiles only the files its change reaches and
# takes the rest from the compiler cache.
VERILATOR_OUTPUT := --output-groups 0
VERILATOR ?= verilator $(VERILATOR_OUTPUT)
SLANG ?= slang
YOSYS ?= yosys
LINT_WAIVERS := rtl/lint_waivers.vlt
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM

COMMON_RTL := $(wildcard rtl/common/*.sv rtl/common/*.svh)

# COMPILER CACHE
# Where ccache is installed, Verilator compiles its C++ through it
# (OBJCACHE of verilated.mk), with the cache under build/ so that a clean
# clone with an empty HOME can use it. The mutant copies are given the cache
# and base folder of the repository they were copied from. Verilator output
# that a mutant leaves unchanged, and its runtime library, are then compiled
# once. The sloppiness is what ccache asks for with Verilator's precompiled
# headers.
CCACHE ?= $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
export CCACHE_MAXSIZE ?= 5G
endif

.PHONY: all lint elab test model clean unit-tests top-tests unit-common \
	$(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS)) elab-ram-macros

all: lint test elab

# LINT
# A variant whose top module is missing fails here.
lint: $(addprefix lint-,$(VARIANTS)) lint-header

# The register header must compile as C on its own.
lint-header:
	gcc -fsyntax-only -Wall -Werror -x c sw/fy_lpddrc_regs.h

$(addprefix lint-,$(VARIANTS)): lint-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/fy_lpddrc_$*.f --top-module fy_lpddrc_$*
	$(SLANG) -f rtl/fy_lpddrc_$*.f --top fy_lpddrc_$*

# ELABORATION
elab: $(addprefix elab-,$(VARIANTS)) elab-ram-macros

$(addprefix elab-,$(VARIANTS)): elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -D SYNTHESIS -f rtl/fy_lpddrc_$*.f --top fy_lpddrc_$*; hierarchy -check -top fy_lpddrc_$*; write_rtlil $(BUILD)/elab/$*.il; script syn/elab.ys" \
	  || { tail -n 30 $(BUILD)/elab/$*.log; exit 1; }
	awk -f syn/undriven.awk $(BUILD)/elab/$*.il

# Register file macro branch of fy_ram_1r1w, as depth:width:macro:tiles
RAM_MACRO_CASES := 32:46:fakeregfile_32x46:1 20:100:fakeregfile_32x46:3 \
	48:288:fakeregfile_64x64:5 64:256:fakeregfile_64x64:4 128:64:fakeregfile_128x64:1

elab-ram-macros:
	@mkdir -p $(BUILD)/elab
	@for lib in 32x46 64x64 128x64; do \
	  test -f $(ASAP7_LIB)/fakeregfile_$$lib.lib || { echo "missing $(ASAP7_LIB)/fakeregfile_$$lib.lib"; exit 1; }; \
	done
	@set -e; for c in $(RAM_MACRO_CASES); do \
	  set -- $$(echo $$c | tr ':' ' '); \
	  echo "fy_ram_1r1w DEPTH=$$1 WIDTH=$$2 on $$4 $$3"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/ram_$$1x$$2.log -p "\
	    read_liberty -lib $(ASAP7_LIB)/fakeregfile_32x46.lib $(ASAP7_LIB)/fakeregfile_64x64.lib \
	      $(ASAP7_LIB)/fakeregfile_128x64.lib; \
	    read_slang -D SYNTHESIS -D FY_ASAP7_MACROS +incdir+rtl/common rtl/common/fy_ram_1r1w.sv \
	      --top fy_ram_1r1w -G DEPTH=$$1 -G WIDTH=$$2; \
	    hierarchy -check; write_rtlil $(BUILD)/elab/ram_$$1x$$2.il; script syn/elab.ys; \
	    select -assert-count $$4 t:$$3" \
	    || { tail -n 30 $(BUILD)/elab/ram_$$1x$$2.log; exit 1; }; \
	  awk -f syn/undriven.awk $(BUILD)/elab/ram_$$1x$$2.il; \
	done

# TESTS
# Each test is a make target that fails on a failed check. A test listed in
# KNOWN_FAILS still runs, and its failure is reported as KNOWN without failing
# the run. Every entry stands in the known-issues list of the README.
# Units whose table rows of dv/mutants/mutants.tsv run in CI.
MUTANT_UNITS := port qos mapq sched refresh rdret regs fsw

KNOWN_FAILS := top-p3rt-rt-isolation top-p3rt-rt-isolation-reverse
# Real-time reads beyond the reserve wait for entries through more than one drain, over their
# latency budget
KNOWN_FAILS += top-p3rt-rt-two-drains

# Tests run TEST_JOBS at a time. Each line of the results is written whole.
TEST_JOBS ?= 4

# WALL-TIME LIMITS
# Every bench build and bench run goes through dv/timed-run, so a stalled one
# fails its test and is listed instead of holding CI to its own limit. Values
# are in seconds. The wall time of every run of make test is kept in
# run_times.txt next to the results.
TIMED_RUN := sh dv/timed-run
UNIT_BUILD_TIMEOUT ?= 3600
UNIT_TIMEOUT ?= 600
UNIT_BUILD_LIMIT = $(TIMED_RUN) $(UNIT_BUILD_TIMEOUT)
UNIT_RUN_LIMIT = $(TIMED_RUN) $(UNIT_TIMEOUT)

define run_tests
	@mkdir -p $(TEST_DIR)
	@printf '%s\n' $(1) | xargs -P $(TEST_JOBS) -I{} sh -c '\
	  t={}; \
	  if $(MAKE) --no-print-directory $$t > $(TEST_DIR)/$$t.log 2>&1; then \
	    echo "PASS $$t" | tee -a $(TEST_RESULTS); \
	  elif echo " $(KNOWN_FAILS) " | grep -q " $$t "; then \
	    echo "KNOWN $$t" | tee -a $(TEST_RESULTS); \
	  else \
	    echo "FAIL $$t" | tee -a $(TEST_RESULTS); \
	    tail -n 20 $(TEST_DIR)/$$t.log; \
	  fi'
endef

unit-tests:
	$(call run_tests,$(UNIT_TESTS))

# The top tests share one bench binary per variant, built first.
top-tests: tb-build-p4 tb-build-p3rt
	$(call run_tests,$(TOP_TESTS))

# The two top-level benches take longest to build. Each is built by a make
# of its own while the unit tests run, and the top tests start once both
# builds have ended. A failed build stops the target with its log, as it
# would as a prerequisite of top-tests.
test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_RESULTS) $(TEST_DIR)/summary.txt $(TEST_DIR)/run_times.txt
	@export FY_RUN_TIMES=$(abspath $(TEST_DIR)/run_times.txt); \
	$(MAKE) --no-print-directory tb-build-p4 > $(TEST_DIR)/tb-build-p4.log 2>&1 & p4=$$!; \
	$(MAKE) --no-print-directory tb-build-p3rt > $(TEST_DIR)/tb-build-p3rt.log 2>&1 & p3rt=$$!; \
	$(MAKE) --no-print-directory unit-tests; status=$$?; \
	for variant in p4 p3rt; do \
	  eval pid=\$$$$variant; \
	  wait $$pid && continue; \
	  cat $(TEST_DIR)/tb-build-$$variant.log; \
	  echo "tb-build-$$variant: FAIL"; \
	  status=1; \
	done; \
	test $$status -eq 0 && $(MAKE) --no-print-directory top-tests
	@passed=$$(grep -c '^PASS' $(TEST_RESULTS) || true); \
	failed=$$(grep -c '^FAIL' $(TEST_RESULTS) || true); \
	known=$$(grep -c '^KNOWN' $(TEST_RESULTS) || true); \
	echo "known issues: $$known tests fail as listed in the README" > $(TEST_DIR)/summary.txt; \
	echo "$$passed passed, $$failed failed" >> $(TEST_DIR)/summary.txt; \
	cat $(TEST_DIR)/summary.txt; \
	test "$$failed" -eq 0 && test "$$passed" -gt 0

# COMMON CELLS
UNIT_COMMON_DIR := $(BUILD)/common
UNIT_COMMON_BIN := $(UNIT_COMMON_DIR)/obj/Vtb_fy_common
UNIT_COMMON_SEEDS ?= 1 2 3 4 5 6 7 8

$(UNIT_COMMON_BIN): $(COMMON_RTL) dv/unit/common/tb_fy_common.sv
	@mkdir -p $(UNIT_COMMON_DIR)
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --no-sched-zero-delay --timescale 1ps/1ps --assert \
	  --x-assign unique --x-initial unique \
	  --build-jobs $(JOBS) -Mdir $(UNIT_COMMON_DIR)/obj --top-module tb_fy_common \
	  +incdir+rtl/common rtl/common/fy_sync.sv rtl/common/fy_reset_sync.sv \
	  rtl/common/fy_async_fifo.sv rtl/common/fy_cdc_handshake.sv rtl/common/fy_ram_1r1w.sv \
	  dv/unit/common/tb_fy_common.sv

# Random runs must finish clean. The rule runs reset one FIFO side alone and
# must stop on the matching assertion.
unit-common: $(UNIT_COMMON_BIN)
	@set -e; for seed in $(UNIT_COMMON_SEEDS); do \
	  log=$(UNIT_COMMON_DIR)/seed_$$seed.log; \
	  $(UNIT_RUN_LIMIT) $(UNIT_COMMON_BIN) +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	    || { tail -n 20 $$log; echo "unit-common seed $$seed: FAIL"; exit 1; }; \
	  grep -q '^TEST PASSED' $$log || { tail -n 20 $$log; echo "unit-common seed $$seed: FAIL"; exit 1; }; \
	  echo "unit-common seed $$seed: PASS"; \
	done
	@set -e; for side in w:a_no_write_reset_alone r:a_no_read_reset_alone; do \
	  set -- $$(echo $$side | tr ':' ' '); \
	  log=$(UNIT_COMMON_DIR)/reset_alone_$$1.log; \
	  if $(UNIT_RUN_LIMIT) $(UNIT_COMMON_BIN) +verilator+seed+1 +fifo_reset_alone=$$1 > $$log 2>&1; then \
	    echo "unit-common FIFO $$1 reset alone: FAIL (run ended clean)"; exit 1; \
	  fi; \
	  grep -q "$$2 failed" $$log || { tail -n 20 $$log; echo "unit-common FIFO $$1 reset alone: FAIL"; exit 1; }; \
	  echo "unit-common FIFO $$1 reset alone flagged by $$2: PASS"; \
	done

# UNIT AND TOP BENCHES
include dv/tb.mk
include dv/tb_perf.mk
include formal/formal.mk
include dv/mutants/mutants.mk
include dv/unit/dev/dev.mk dv/unit/qos/qos.mk dv/unit/refresh/refresh.mk dv/unit/sched/sched.mk dv/unit/port/port.mk dv/unit/mapq/mapq.mk dv/unit/rdret/rdret.mk dv/unit/regs/regs.mk dv/unit/fsw/fsw.mk
include dv/coverage.mk

# MODEL
model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)

# SYNTHESIS
# The OpenROAD flow runs where it is installed, with syn/config.mk as its
# design config and every output under build/syn. synth runs synth-p4 and
# synth-p3rt, which take the variant tops whole. synth-unit takes
# UNIT=<module> and, optionally, UNIT_PARAMS="NAME=VALUE ...". pnr lays out
# each design in PNR_DESIGNS from scratch, as the module PNR_TOP_<design>
# (the design itself by default) with parameters from PNR_PARAMS_<design>.
SYN_DIR := $(BUILD)/syn
SYN_CORES ?= 2
UNIT ?=
UNIT_PARAMS ?=
PNR_DESIGNS ?= fy_refresh fy_fsw fy_rdret fy_qos fy_regs fy_mapq fy_sched fy_port_rt fy_port

# The real-time port of P3RT is port 2, read-only, with deadlines from ARUSER.
# fy_port has 56,792 cells from synth-unit at its full sizes in this
# configuration, so both configurations are laid out with fewer reads, ROB
# slots and FIFO entries. The 256-bit datapath and both clocks are kept.
PNR_TOP_fy_port_rt ?= fy_port
PNR_PARAMS_fy_port_rt ?= PORT_ID=2 READ_ONLY=1 USE_ARUSER=1 MAX_READS=32 ROB_BANK_SLOTS=32 \
	CMD_FIFO_DEPTH=4 DATA_FIFO_DEPTH=4 READ_FIFO_DEPTH=4
PNR_PARAMS_fy_port ?= MAX_READS=16 ROB_BANK_SLOTS=16 CMD_FIFO_DEPTH=4 DATA_FIFO_DEPTH=2 \
	READ_FIFO_DEPTH=4
PNR_PARAMS_fy_qos ?= NUM_PORTS=4
# fy_regs has 46,169 cells with four ports, so it is laid out with two, and
# with the real-time reserve floor of P3RT.
PNR_PARAMS_fy_regs ?= NUM_PORTS=2 RT_RESERVE_MIN=16
# fy_sched has 63,434 cells at 48 entries, so the two queue units are laid
# out with a 16-entry queue.
PNR_PARAMS_fy_mapq ?= DEPTH=16
PNR_PARAMS_fy_sched ?= DEPTH=16

SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYN_DIR)) \
	NUM_CORES=$(SYN_CORES)

.PHONY: synth synth-unit pnr $(addprefix synth-,$(VARIANTS))

# Synthesize $(1) with parameters $(2) from scratch under the build name $(3),
# the module name by default, then time it. Fails on a missing cell count,
# area or slack, on negative setup slack at the slow corner for any clock or
# on the crossing paths, and on any crossing path left unconstrained.
syn_name = $(or $(3),$(1))

define syn_run
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_DIR)/$(syn_name).summary
	@date +%s > $(SYN_DIR)/$(syn_name).start
	$(SYN_FLOW) FY_TOP=$(1) FY_NAME=$(syn_name) FY_PARAMS="$(2)" clean_synth
	$(SYN_FLOW) FY_TOP=$(1) FY_NAME=$(syn_name) FY_PARAMS="$(2)" synth
	FY_SUMMARY=$(abspath $(SYN_DIR)/$(syn_name).summary) $(SYN_FLOW) FY_TOP=$(1) FY_NAME=$(syn_name) \
	  FY_PARAMS="$(2)" run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=2_timing
	@test -s $(SYN_DIR)/$(syn_name).summary || { echo "$(syn_name): no timing summary"; exit 1; }
	@echo "run time (s): $$(( $$(date +%s) - $$(cat $(SYN_DIR)/$(syn_name).start) ))" \
	  >> $(SYN_DIR)/$(syn_name).summary
	@awk '/CPU time: user/ { for (i = 1; i < NF; i++) if ($$i == "user") cpu = $$(i + 1) } \
	  END { if (cpu == "") { print "synthesis CPU time missing" > "/dev/stderr"; exit 1 } \
	    printf "synthesis CPU time (s): %d\n", cpu }' \
	  $(SYN_DIR)/logs/asap7/$(syn_name)/base/1_2_yosys.log >> $(SYN_DIR)/$(syn_name).summary
	@cat $(SYN_DIR)/$(syn_name).summary
	@awk -F': ' '/^cells:/ { cells = ($$2 ~ /^[0-9]+$$/ && $$2 > 0) } \
	  /^area/ { area = ($$2 ~ /^[0-9.]+$$/ && $$2 > 0) } \
	  /^worst setup slack/ { found = 1; \
	    if ($$2 !~ /^-?[0-9.]+$$/) { print "$(syn_name): " $$1 " missing"; bad = 1 } \
	    else if ($$2 < 0) bad = 1 } \
	  END { if (!cells) print "$(syn_name): cell count missing"; if (!area) print "$(syn_name): area missing"; \
	    if (!found) print "$(syn_name): slack missing from summary"; exit (!cells || !area || !found || bad) }' \
	  $(SYN_DIR)/$(syn_name).summary
	@awk -F': ' '/^crossing paths checked:/ { checked = $$2 } \
	  /^unconstrained crossing paths:/ { unconstrained = $$2 } \
	  /^worst crossing setup slack/ { slack = $$2 } \
	  END { if (checked !~ /^[0-9]+$$/ || unconstrained !~ /^[0-9]+$$/) { print "$(syn_name): crossing count missing"; exit 1 } \
	    if (unconstrained > 0) { print "$(syn_name): " unconstrained " crossing paths unconstrained"; exit 1 } \
	    if (slack == "none" && checked == 0) exit 0; \
	    if (slack !~ /^-?[0-9.]+$$/) { print "$(syn_name): crossing slack missing"; exit 1 } \
	    if (slack < 0) { print "$(syn_name): negative crossing slack"; exit 1 } }' \
	  $(SYN_DIR)/$(syn_name).summary
endef

synth: $(addprefix synth-,$(VARIANTS))

$(addprefix synth-,$(VARIANTS)): synth-%:
	$(call syn_run,fy_lpddrc_$*,)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	$(call syn_run,$(UNIT),$(UNIT_PARAMS))

pnr: $(addprefix pnr-,$(PNR_DESIGNS))

PNR_FLOW = $(SYN_FLOW) FY_NAME=$* FY_TOP=$(or $(PNR_TOP_$*),$*) FY_PARAMS="$(PNR_PARAMS_$*)"

pnr-%:
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_DIR)/$*.signoff
	@date +%s > $(SYN_DIR)/$*.pnr_start
	$(PNR_FLOW) clean_all
	$(PNR_FLOW) finish
	FY_SUMMARY=$(abspath $(SYN_DIR)/$*.signoff) $(PNR_FLOW) \
	  run RUN_SCRIPT=$(abspath syn/signoff.tcl) RUN_LOG_NAME_STEM=7_signoff
	@test -s $(SYN_DIR)/$*.signoff || { echo "$*: no signoff summary"; exit 1; }
	@awk '$$NF == "cells" && $$1 ~ /^[0-9]+$$/ { cells = $$1 } \
	  END { if (cells == "") { print "$*: no cell count in synth_stat.txt" > "/dev/stderr"; exit 1 } \
	    print "cells after synthesis: " cells }' \
	  $(SYN_DIR)/reports/asap7/$*/base/synth_stat.txt >> $(SYN_DIR)/$*.signoff
	@echo "run time (s): $$(( $$(date +%s) - $$(cat $(SYN_DIR)/$*.pnr_start) ))" >> $(SYN_DIR)/$*.signoff
	@cat $(SYN_DIR)/$*.signoff
	@grep -qx 'result: PASS' $(SYN_DIR)/$*.signoff

# NETLIST SIMULATION
include dv/gls.mk
