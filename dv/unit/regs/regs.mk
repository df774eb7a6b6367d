# REGISTER FILE UNIT TEST
UNIT_REGS_DIR := $(BUILD)/regs
UNIT_REGS_SEEDS ?= 1 2 3
UNIT_REGS_PORTS ?= 4 3
# The 3-port build stands for P3RT, with its real-time reserve floor.
UNIT_REGS_RESERVE_MIN_4 := 0
UNIT_REGS_RESERVE_MIN_3 := 16
UNIT_REGS_RTL := rtl/common/fy_pkg.sv rtl/common/fy_sync.sv rtl/common/fy_reset_sync.sv \
	rtl/common/fy_cdc_handshake.sv rtl/regs/fy_regs_pkg.sv rtl/regs/fy_regs_file.sv \
	rtl/regs/fy_regs_cfg_cdc.sv rtl/regs/fy_regs_table_cdc.sv rtl/regs/fy_regs_port_cdc.sv \
	rtl/regs/fy_regs.sv

.PHONY: unit-regs lint-regs

$(UNIT_REGS_DIR)/obj_%/Vtb_fy_regs: $(UNIT_REGS_RTL) dv/unit/regs/tb_fy_regs.sv
	@mkdir -p $(UNIT_REGS_DIR)
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --timescale 1ps/1ps --assert \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY \
	  +define+TB_NUM_PORTS=$* +define+TB_RT_RESERVE_MIN=$(or $(UNIT_REGS_RESERVE_MIN_$*),0) \
	  --build-jobs $(JOBS) -Mdir $(UNIT_REGS_DIR)/obj_$* \
	  --top-module tb_fy_regs +incdir+rtl/common $(UNIT_REGS_RTL) dv/unit/regs/tb_fy_regs.sv

# Linted without and with the P3RT floor, which has its own generate branch
lint-regs:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_REGS_RTL) \
	  --top-module fy_regs
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_REGS_RTL) \
	  --top-module fy_regs -GRT_RESERVE_MIN=$(UNIT_REGS_RESERVE_MIN_3)
	$(SLANG) -I rtl/common $(UNIT_REGS_RTL) --top fy_regs
	$(SLANG) -I rtl/common $(UNIT_REGS_RTL) --top fy_regs -G RT_RESERVE_MIN=$(UNIT_REGS_RESERVE_MIN_3)

# Every seed and port count must end with TEST PASSED.
unit-regs: $(foreach n,$(UNIT_REGS_PORTS),$(UNIT_REGS_DIR)/obj_$(n)/Vtb_fy_regs)
	@set -e; for ports in $(UNIT_REGS_PORTS); do for seed in $(UNIT_REGS_SEEDS); do \
	  log=$(UNIT_REGS_DIR)/ports$${ports}_seed$${seed}.log; \
	  $(UNIT_RUN_LIMIT) $(UNIT_REGS_DIR)/obj_$${ports}/Vtb_fy_regs +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $$log 2>&1 \
	    || { tail -n 20 $$log; echo "unit-regs ports $$ports seed $$seed: FAIL"; exit 1; }; \
	  grep -q '^TEST PASSED' $$log \
	    || { tail -n 20 $$log; echo "unit-regs ports $$ports seed $$seed: FAIL"; exit 1; }; \
	  echo "unit-regs ports $$ports seed $$seed: PASS"; \
	done; done
