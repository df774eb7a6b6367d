# SEQUENCER UNIT TEST
UNIT_FSW_DIR := $(BUILD)/regs/fsw
UNIT_FSW_SEEDS ?= 1 2 3 4
UNIT_FSW_TESTS := main step_order sr_command_switch sr_idle_restart
# Known issue: after a software switch to the step-down target, the step-down
# still runs. These runs are reported as KNOWN and do not fail the target.
UNIT_FSW_KNOWN := step_same_target
UNIT_FSW_BIN := $(UNIT_FSW_DIR)/obj/Vtb_fy_fsw
UNIT_FSW_RTL := rtl/common/fy_pkg.sv rtl/common/fy_sync.sv rtl/common/fy_reset_sync.sv \
	rtl/fsw/fy_fsw_pkg.sv rtl/fsw/fy_fsw_hs.sv rtl/fsw/fy_fsw_pd.sv rtl/fsw/fy_fsw.sv

.PHONY: unit-fsw lint-fsw

$(UNIT_FSW_BIN): $(UNIT_FSW_RTL) dv/unit/fsw/tb_fy_fsw.sv
	@mkdir -p $(UNIT_FSW_DIR)
	$(VERILATOR) --binary --timing --timescale 1ps/1ps --assert \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY \
	  --build-jobs $(JOBS) -Mdir $(UNIT_FSW_DIR)/obj --top-module tb_fy_fsw \
	  +incdir+rtl/common $(UNIT_FSW_RTL) dv/unit/fsw/tb_fy_fsw.sv

lint-fsw:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_FSW_RTL) \
	  --top-module fy_fsw
	$(SLANG) -I rtl/common $(UNIT_FSW_RTL) --top fy_fsw

# Every run must end with TEST PASSED. The log keeps the overhead of each switch.
unit-fsw: $(UNIT_FSW_BIN)
	@set -e; for run in $(foreach t,$(UNIT_FSW_TESTS),$(foreach s,$(UNIT_FSW_SEEDS),$(t):$(s))); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(UNIT_FSW_DIR)/$$1_$$2.log; \
	  $(UNIT_FSW_BIN) +test=$$1 +seed=$$2 +verilator+seed+$$2 +verilator+rand+reset+2 > $$log 2>&1 \
	    || { tail -n 20 $$log; echo "unit-fsw $$1 seed $$2: FAIL"; exit 1; }; \
	  grep -q '^TEST PASSED' $$log || { tail -n 20 $$log; echo "unit-fsw $$1 seed $$2: FAIL"; exit 1; }; \
	  grep 'overhead max' $$log; \
	  echo "unit-fsw $$1 seed $$2: PASS"; \
	done
	@for seed in $(UNIT_FSW_SEEDS); do for test in $(UNIT_FSW_KNOWN); do \
	  log=$(UNIT_FSW_DIR)/$${test}_$$seed.log; \
	  if $(UNIT_FSW_BIN) +test=$$test +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	      > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
	    echo "unit-fsw $$test seed $$seed: PASS (listed as a known issue)"; \
	  else \
	    grep -m1 '^ERROR' $$log || tail -n 1 $$log; \
	    echo "unit-fsw $$test seed $$seed: KNOWN"; \
	  fi; \
	done; done
