# DEVICE MODEL SELF-TEST
BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator

UNIT_DEV_DIR := $(BUILD)/dev
UNIT_DEV_BIN := $(UNIT_DEV_DIR)/obj/Vfy_dev_unit_tb
UNIT_DEV_SOURCES := rtl/common/fy_pkg.sv dv/tb/fy_dev_pkg.sv dv/tb/fy_clk_if.sv \
	dv/tb/fy_phy_if.sv dv/tb/fy_tb_rst_if.sv dv/tb/fy_tb_clkgen.sv \
	dv/unit/dev/fy_dev_unit_pkg.sv dv/unit/dev/fy_dev_unit_tb.sv
UNIT_DEV_DEPS := $(UNIT_DEV_SOURCES) dv/tb/fy_dev_cfg.svh dv/tb/fy_device.svh \
	dv/tb/fy_phy_model.svh $(wildcard dv/unit/dev/*.svh)

.PHONY: unit-dev

$(UNIT_DEV_BIN): $(UNIT_DEV_DEPS)
	@mkdir -p $(UNIT_DEV_DIR)/obj
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --assert --timescale 1ps/100fs \
	  --build-jobs $(JOBS) -Mdir $(UNIT_DEV_DIR)/obj --top-module fy_dev_unit_tb \
	  +incdir+rtl/common +incdir+dv/tb +incdir+dv/unit/dev $(UNIT_DEV_SOURCES)

# The checks provoke device violations on purpose, and each one is an $error,
# so the error limit is lifted and the verdict is the summary line.
unit-dev: $(UNIT_DEV_BIN)
	@log=$(UNIT_DEV_DIR)/unit-dev.log; \
	$(UNIT_RUN_LIMIT) $(UNIT_DEV_BIN) +verilator+error+limit+1000000 +verilator+seed+1 > $$log 2>&1; code=$$?; \
	grep -E '^FAIL' $$log || true; \
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log || echo "unit-dev: no summary line"; \
	test $$code -eq 0 && grep -qE '^[0-9]+ passed, 0 failed$$' $$log
