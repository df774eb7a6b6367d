# TOP-LEVEL TESTBENCH
BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator

TB_DIR := $(BUILD)/tb
TB_LIST := dv/tests/top_tests.list
TB_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ps/100fs \
	--x-assign unique --x-initial unique -Wno-fatal --build-jobs $(JOBS) \
	+incdir+dv/tb --top-module tb_top
TB_SOURCES := dv/tb/fy_phy_if.sv dv/tb/fy_clk_if.sv dv/tb/fy_axi_if.sv dv/tb/fy_apb_if.sv \
	dv/tb/fy_tb_rst_if.sv dv/tb/fy_tb_clkgen.sv dv/tb/fy_dev_pkg.sv dv/tb/fy_tb_pkg.sv \
	dv/tb/tb_top.sv
TB_DEPS := $(TB_SOURCES) $(wildcard dv/tb/*.svh) $(wildcard rtl/*/*.sv rtl/*/*.svh) \
	rtl/fy_lpddrc_p4.f rtl/fy_lpddrc_p3rt.f
TB_BIN_P4 := $(TB_DIR)/p4/Vtb_top
TB_BIN_P3RT := $(TB_DIR)/p3rt/Vtb_top

# Wall time per run and per bench build in seconds. A run or build cut here
# fails.
TB_TIMEOUT ?= 1800
TB_BUILD_TIMEOUT ?= 3600
TB_RUN_LIMIT = $(TIMED_RUN) $(TB_TIMEOUT)
TB_BUILD_LIMIT = $(TIMED_RUN) $(TB_BUILD_TIMEOUT)

# Test list: name, variant and seeds, one test a line. A P4 test runs as
# top-<name> and a P3RT test as top-p3rt-<name>.
TB_TARGET = $(if $(filter p3rt,$(2)),top-p3rt-$(1),top-$(1))
TB_ENTRIES := $(shell awk '!/^\#/ && NF {print $$1 ":" $$2}' $(TB_LIST))
TB_SEEDS = $(shell awk '$$1 == "$(1)" && $$2 == "$(2)" {for (i = 3; i <= NF; i++) print $$i}' $(TB_LIST))
TB_TARGETS := $(foreach e,$(TB_ENTRIES),$(call TB_TARGET,$(word 1,$(subst :, ,$(e))),$(word 2,$(subst :, ,$(e)))))
TOP_TESTS += $(TB_TARGETS)

.PHONY: tb-build-p4 tb-build-p3rt $(TB_TARGETS)

tb-build-p4: $(TB_BIN_P4)
tb-build-p3rt: $(TB_BIN_P3RT)

$(TB_BIN_P4): $(TB_DEPS)
	@mkdir -p $(TB_DIR)/p4
	$(TB_BUILD_LIMIT) $(VERILATOR) $(TB_VERILATOR_FLAGS) -Mdir $(TB_DIR)/p4 -f rtl/fy_lpddrc_p4.f $(TB_SOURCES) \
	  > $(TB_DIR)/p4/build.log 2>&1 || { tail -n 40 $(TB_DIR)/p4/build.log; exit 1; }

$(TB_BIN_P3RT): $(TB_DEPS)
	@mkdir -p $(TB_DIR)/p3rt
	$(TB_BUILD_LIMIT) $(VERILATOR) $(TB_VERILATOR_FLAGS) -DFY_P3RT -Mdir $(TB_DIR)/p3rt -f rtl/fy_lpddrc_p3rt.f \
	  $(TB_SOURCES) > $(TB_DIR)/p3rt/build.log 2>&1 || { tail -n 40 $(TB_DIR)/p3rt/build.log; exit 1; }

# One run per seed, from random initial values drawn with the same seed. A
# run passes only when it exits clean and prints its PASS line, so a crash,
# an assertion stop, a wall-time cut or a missing line is a failure.
# TOP_SEEDS replaces the listed seeds of the test, to try new ones
# (make top-random TOP_SEEDS="11 12").
TOP_SEEDS ?=

define tb_test_rule
$(call TB_TARGET,$(1),$(2)): $(if $(filter p3rt,$(2)),$(TB_BIN_P3RT),$(TB_BIN_P4))
	@mkdir -p $(TB_DIR)/logs
	@status=0; for seed in $(or $(TOP_SEEDS),$(call TB_SEEDS,$(1),$(2))); do \
	  log=$(TB_DIR)/logs/$(2)_$(1)_$$$$seed.log; \
	  $(TB_RUN_LIMIT) $(if $(filter p3rt,$(2)),$(TB_BIN_P3RT),$(TB_BIN_P4)) +test=$(1) +seed=$$$$seed \
	    +verilator+seed+$$$$seed +verilator+rand+reset+2 > $$$$log 2>&1; code=$$$$?; \
	  line=$$$$(grep -E '^(PASS|FAIL) top-' $$$$log | tail -n 1); \
	  if [ $$$$code -eq 0 ] && echo "$$$$line" | grep -q '^PASS'; then \
	    echo "$$$$line ($(2))"; \
	  else \
	    status=1; \
	    if [ -n "$$$$line" ]; then echo "$$$$line ($(2))"; \
	    else echo "FAIL top-$(1) seed=$$$$seed ($(2)): exit $$$$code, $$$$(grep -m1 -E '%Error|FY_ERROR|Assertion|TIME LIMIT' $$$$log)"; fi; \
	  fi; \
	done; exit $$$$status
endef
$(foreach e,$(TB_ENTRIES),$(eval $(call tb_test_rule,$(word 1,$(subst :, ,$(e))),$(word 2,$(subst :, ,$(e))))))

# SELF-TEST OF THE TESTBENCH
# The host-side classes run against a behavioural stand-in of the P4 top that
# answers AXI from a flat memory and has no PHY side. Clean runs must pass.
# Each fault run (a flipped read bit, a lost B, regions ignored on reads, no
# RLAST, one block mixing two overlapping writes) must fail on the check named
# next to it, where a dot stands for a space.
TB_SELFTEST_BIN := $(TB_DIR)/selftest/Vtb_top

$(TB_SELFTEST_BIN): $(TB_SOURCES) $(wildcard dv/tb/*.svh) dv/unit/host/fy_mock_lpddrc_p4.sv
	@mkdir -p $(TB_DIR)/selftest
	$(TB_BUILD_LIMIT) $(VERILATOR) $(TB_VERILATOR_FLAGS) -DFY_STAND_IN -Mdir $(TB_DIR)/selftest +incdir+rtl/common \
	  rtl/common/fy_pkg.sv dv/tb/fy_phy_if.sv dv/tb/fy_clk_if.sv dv/tb/fy_axi_if.sv \
	  dv/tb/fy_apb_if.sv dv/tb/fy_tb_rst_if.sv dv/tb/fy_tb_clkgen.sv dv/tb/fy_dev_pkg.sv \
	  dv/tb/fy_tb_pkg.sv dv/unit/host/fy_mock_lpddrc_p4.sv dv/tb/tb_top.sv \
	  > $(TB_DIR)/selftest/build.log 2>&1 || { tail -n 40 $(TB_DIR)/selftest/build.log; exit 1; }

# Directed cases of the reference model ordering and region rules
TB_REFMODEL_BIN := $(TB_DIR)/refmodel/Vtb_fy_ref_model

$(TB_REFMODEL_BIN): $(TB_SOURCES) $(wildcard dv/tb/*.svh) dv/unit/host/tb_fy_ref_model.sv
	@mkdir -p $(TB_DIR)/refmodel
	$(TB_BUILD_LIMIT) $(VERILATOR) --binary --timing --assert --timescale 1ps/100fs -Wno-fatal --build-jobs $(JOBS) \
	  +incdir+dv/tb +incdir+rtl/common -Mdir $(TB_DIR)/refmodel --top-module tb_fy_ref_model \
	  rtl/common/fy_pkg.sv dv/tb/fy_phy_if.sv dv/tb/fy_clk_if.sv dv/tb/fy_axi_if.sv \
	  dv/tb/fy_apb_if.sv dv/tb/fy_tb_rst_if.sv dv/tb/fy_dev_pkg.sv dv/tb/fy_tb_pkg.sv \
	  dv/unit/host/tb_fy_ref_model.sv \
	  > $(TB_DIR)/refmodel/build.log 2>&1 || { tail -n 40 $(TB_DIR)/refmodel/build.log; exit 1; }

.PHONY: tb-selftest
tb-selftest: $(TB_SELFTEST_BIN) $(TB_REFMODEL_BIN)
	@mkdir -p $(TB_DIR)/logs
	@$(UNIT_RUN_LIMIT) $(TB_REFMODEL_BIN) > $(TB_DIR)/logs/refmodel.log 2>&1; \
	grep -q '^PASS ref-model' $(TB_DIR)/logs/refmodel.log || { cat $(TB_DIR)/logs/refmodel.log; exit 1; }; \
	grep '^PASS ref-model' $(TB_DIR)/logs/refmodel.log
	@set -e; for t in smoke:1 random:1 random:2 overlap:1; do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(TB_DIR)/logs/selftest_$$1_$$2.log; \
	  if $(UNIT_RUN_LIMIT) $(TB_SELFTEST_BIN) +test=$$1 +seed=$$2 +txns=150 +stand_in > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    echo "selftest $$1 seed $$2: PASS"; \
	  else grep -m3 -E 'FAIL|%Error|FY_ERROR' $$log; echo "selftest $$1 seed $$2: FAIL"; exit 1; fi; \
	done
	@set -e; for f in 1:smoke:data 2:smoke:watchdog 3:regions:region 4:smoke:RLAST \
	  5:overlap:whole.write; do \
	  mode=$${f%%:*}; rest=$${f#*:}; test=$${rest%%:*}; expect=$${rest#*:}; \
	  log=$(TB_DIR)/logs/selftest_fault_$$mode.log; \
	  if $(UNIT_RUN_LIMIT) $(TB_SELFTEST_BIN) +test=$$test +seed=1 +stand_in +mock_fault=$$mode > $$log 2>&1; then \
	    echo "selftest fault $$mode: FAIL (run ended clean)"; exit 1; \
	  fi; \
	  grep -q "^FAIL top-$$test.*$$expect" $$log || { tail -n 5 $$log; echo "selftest fault $$mode: FAIL"; exit 1; }; \
	  echo "selftest fault $$mode caught ($$expect): PASS"; \
	done
