# COMMAND QUEUE UNIT BENCH
# Three builds: the shipped depth without and with a real-time port, and a
# small queue that fills often. A run passes only when it prints TEST PASSED.
# Every test checks the row-hit bit of each valid entry in every cycle, and
# rowhit fails unless row commands met admissions in both orders.
UNIT_MAPQ_DIR := $(BUILD)/mapq
UNIT_MAPQ_RTL := rtl/common/fy_pkg.sv rtl/common/fy_ram_1r1w.sv rtl/mapq/fy_mapq_alloc.sv \
	rtl/mapq/fy_mapq_age.sv rtl/mapq/fy_mapq_dep.sv rtl/mapq/fy_mapq_urgency.sv rtl/mapq/fy_mapq.sv
UNIT_MAPQ_TB := dv/unit/mapq/tb_fy_mapq.sv
UNIT_MAPQ_SEEDS ?= 1 2 3
UNIT_MAPQ_TESTS := reuse retry random errors urgency full reset rowhit budget rt_urgent


.PHONY: unit-mapq lint-mapq

UNIT_MAPQ_PARAMS_p4 := -GDEPTH=48 -GRT_PORT=4
UNIT_MAPQ_PARAMS_p3rt := -GDEPTH=48 -GRT_PORT=2
UNIT_MAPQ_PARAMS_small := -GDEPTH=8 -GRT_PORT=2

$(UNIT_MAPQ_DIR)/%/Vtb_fy_mapq: $(UNIT_MAPQ_RTL) rtl/common/fy_assert.svh $(UNIT_MAPQ_TB)
	@mkdir -p $(UNIT_MAPQ_DIR)/$*
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert --x-assign unique --x-initial unique \
	  --build-jobs $(JOBS) -Mdir $(UNIT_MAPQ_DIR)/$* --top-module tb_fy_mapq $(UNIT_MAPQ_PARAMS_$*) \
	  +incdir+rtl/common $(UNIT_MAPQ_RTL) $(UNIT_MAPQ_TB)

lint-mapq:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_MAPQ_RTL) \
	  --top-module fy_mapq
	$(SLANG) +incdir+rtl/common $(UNIT_MAPQ_RTL) --top fy_mapq

unit-mapq: $(UNIT_MAPQ_DIR)/p4/Vtb_fy_mapq $(UNIT_MAPQ_DIR)/p3rt/Vtb_fy_mapq \
	$(UNIT_MAPQ_DIR)/small/Vtb_fy_mapq
	@set -e; for run in $(foreach b,p4 p3rt small,$(foreach t,$(UNIT_MAPQ_TESTS),\
	  $(foreach s,$(UNIT_MAPQ_SEEDS),$(b):$(t):$(s)))); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(UNIT_MAPQ_DIR)/$$1_$$2_$$3.log; \
	  if $(UNIT_RUN_LIMIT) $(UNIT_MAPQ_DIR)/$$1/Vtb_fy_mapq +test=$$2 +verilator+seed+$$3 > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log; then \
	    echo "unit-mapq $$1 $$2 seed $$3: PASS"; \
	  else \
	    tail -n 20 $$log; echo "unit-mapq $$1 $$2 seed $$3: FAIL"; exit 1; \
	  fi; \
	done
