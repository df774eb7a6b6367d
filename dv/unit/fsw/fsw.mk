# SEQUENCER UNIT TEST
UNIT_FSW_DIR := $(BUILD)/regs/fsw
UNIT_FSW_SEEDS ?= 1 2 3 4
UNIT_FSW_TESTS := main step_order step_same_target step_fixed_target step_floor_events \
	sr_command_switch sr_stop_wake sr_idle_restart sr_port_reset sr_status_hold sr_entry_window \
	pd_refresh pd_race pd_reentry refuse sr_bound
UNIT_FSW_BIN := $(UNIT_FSW_DIR)/obj/Vtb_fy_fsw
UNIT_FSW_RTL := rtl/common/fy_pkg.sv rtl/common/fy_sync.sv rtl/common/fy_reset_sync.sv \
	rtl/fsw/fy_fsw_pkg.sv rtl/fsw/fy_fsw_hs.sv rtl/fsw/fy_fsw_pd.sv rtl/fsw/fy_fsw_budget.sv \
	rtl/fsw/fy_fsw_inject.sv rtl/fsw/fy_fsw_req.sv rtl/fsw/fy_fsw_seq.sv \
	rtl/fsw/fy_fsw.sv

.PHONY: unit-fsw lint-fsw

$(UNIT_FSW_BIN): $(UNIT_FSW_RTL) dv/unit/fsw/tb_fy_fsw.sv
	@mkdir -p $(UNIT_FSW_DIR)
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --timescale 1ps/1ps --assert \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY \
	  --build-jobs $(JOBS) -Mdir $(UNIT_FSW_DIR)/obj --top-module tb_fy_fsw \
	  +incdir+rtl/common $(UNIT_FSW_RTL) dv/unit/fsw/tb_fy_fsw.sv

lint-fsw:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_FSW_RTL) \
	  --top-module fy_fsw
	$(SLANG) -I rtl/common $(UNIT_FSW_RTL) --top fy_fsw

# Every run must end with TEST PASSED. The log keeps the overhead of each switch.
# The sr_past_bound runs must instead stop on the bound check of the
# sequencer.
unit-fsw: $(UNIT_FSW_BIN)
	@set -e; for run in $(foreach t,$(UNIT_FSW_TESTS),$(foreach s,$(UNIT_FSW_SEEDS),$(t):$(s))); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(UNIT_FSW_DIR)/$$1_$$2.log; \
	  $(UNIT_RUN_LIMIT) $(UNIT_FSW_BIN) +test=$$1 +seed=$$2 +verilator+seed+$$2 +verilator+rand+reset+2 > $$log 2>&1 \
	    || { tail -n 20 $$log; echo "unit-fsw $$1 seed $$2: FAIL"; exit 1; }; \
	  grep -q '^TEST PASSED' $$log || { tail -n 20 $$log; echo "unit-fsw $$1 seed $$2: FAIL"; exit 1; }; \
	  grep 'overhead max' $$log; \
	  echo "unit-fsw $$1 seed $$2: PASS"; \
	done
	@set -e; for seed in $(UNIT_FSW_SEEDS); do \
	  log=$(UNIT_FSW_DIR)/sr_past_bound_$$seed.log; \
	  if $(UNIT_RUN_LIMIT) $(UNIT_FSW_BIN) +test=sr_past_bound +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $$log 2>&1; then \
	    tail -n 20 $$log; echo "unit-fsw sr_past_bound seed $$seed: FAIL (run ended clean)"; exit 1; \
	  fi; \
	  grep -q "a_self_refresh_within_bound failed" $$log \
	    || { tail -n 20 $$log; echo "unit-fsw sr_past_bound seed $$seed: FAIL"; exit 1; }; \
	  echo "unit-fsw sr_past_bound seed $$seed flagged by a_self_refresh_within_bound: PASS"; \
	done
