# AXI PORT UNIT TEST
UNIT_PORT_DIR := $(BUILD)/port
# Seeds 1 to 4 draw a cclk near half the port clock, 5 to 7 a faster, a
# slower and a nearly equal one.
UNIT_PORT_SEEDS ?= 1 2 3 4 5 6 7
# meta is rw with the controller reset notice and the R and B write pointers
# resolving a changed input one cycle late at random.
UNIT_PORT_VARIANTS ?= rw ro meta
UNIT_PORT_RTL := rtl/common/fy_pkg.sv rtl/common/fy_sync.sv rtl/common/fy_reset_sync.sv \
	rtl/common/fy_async_fifo.sv rtl/common/fy_ram_1r1w.sv rtl/port/fy_port_pkg.sv \
	rtl/port/fy_port_fifo.sv rtl/port/fy_port_burst.sv rtl/port/fy_port_rd_split.sv \
	rtl/port/fy_port_wr_split.sv rtl/port/fy_port_rob.sv rtl/port/fy_port_stats.sv rtl/port/fy_port_front.sv rtl/port/fy_port_reset.sv \
	rtl/port/fy_port.sv
UNIT_PORT_DEFINES_rw :=
UNIT_PORT_DEFINES_ro := +define+TB_READ_ONLY
UNIT_PORT_DEFINES_meta := +define+FY_SYNC_RANDOM_DELAY +define+TB_METASTABILITY
# small is rw at the reduced sizes of the fy_port layout. It is not in the
# default list and runs with UNIT_PORT_VARIANTS=small.
UNIT_PORT_DEFINES_small := +define+TB_SMALL

.PHONY: unit-port lint-port

$(UNIT_PORT_DIR)/obj_%/Vtb_fy_port: $(UNIT_PORT_RTL) rtl/common/fy_assert.svh dv/unit/port/tb_fy_port.sv
	@mkdir -p $(UNIT_PORT_DIR)
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --no-sched-zero-delay --timescale 1ps/1ps --assert \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  $(UNIT_PORT_DEFINES_$*) --build-jobs $(JOBS) -Mdir $(UNIT_PORT_DIR)/obj_$* \
	  --top-module tb_fy_port +incdir+rtl/common $(UNIT_PORT_RTL) dv/unit/port/tb_fy_port.sv

lint-port:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_PORT_RTL) \
	  --top-module fy_port
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_PORT_RTL) \
	  --top-module fy_port -GREAD_ONLY=1 -GUSE_ARUSER=1
	$(SLANG) -I rtl/common $(UNIT_PORT_RTL) --top fy_port
	$(SLANG) -I rtl/common $(UNIT_PORT_RTL) --top fy_port -G READ_ONLY=1 -G USE_ARUSER=1

# Every seed of both variants must end with TEST PASSED, so a crash or a
# missing line fails the target.
unit-port: $(foreach v,$(UNIT_PORT_VARIANTS),$(UNIT_PORT_DIR)/obj_$(v)/Vtb_fy_port)
	@set -e; for variant in $(UNIT_PORT_VARIANTS); do for seed in $(UNIT_PORT_SEEDS); do \
	  log=$(UNIT_PORT_DIR)/$${variant}_seed$${seed}.log; \
	  $(UNIT_RUN_LIMIT) $(UNIT_PORT_DIR)/obj_$${variant}/Vtb_fy_port +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $$log 2>&1 \
	    || { tail -n 20 $$log; echo "unit-port $$variant seed $$seed: FAIL"; exit 1; }; \
	  grep -q '^TEST PASSED' $$log \
	    || { tail -n 20 $$log; echo "unit-port $$variant seed $$seed: FAIL"; exit 1; }; \
	  echo "unit-port $$variant seed $$seed: PASS"; \
	done; done
