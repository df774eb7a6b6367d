# READ RETURN UNIT BENCH
# A run passes only when it prints TEST PASSED. The orphan run returns read
# data with no tag and must stop on the matching assertion.
UNIT_RDRET_DIR := $(BUILD)/mapq/rdret
UNIT_RDRET_BIN := $(UNIT_RDRET_DIR)/obj/Vtb_fy_rdret
UNIT_RDRET_RTL := rtl/common/fy_pkg.sv rtl/rdret/fy_rdret.sv
UNIT_RDRET_TB := dv/unit/rdret/tb_fy_rdret.sv
UNIT_RDRET_SEEDS ?= 1 2 3
UNIT_RDRET_TESTS := random window window1 window_floor reset


.PHONY: unit-rdret lint-rdret

$(UNIT_RDRET_BIN): $(UNIT_RDRET_RTL) rtl/common/fy_assert.svh $(UNIT_RDRET_TB)
	@mkdir -p $(UNIT_RDRET_DIR)
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert --x-assign unique --x-initial unique \
	  --build-jobs $(JOBS) -Mdir $(UNIT_RDRET_DIR)/obj --top-module tb_fy_rdret \
	  +incdir+rtl/common $(UNIT_RDRET_RTL) $(UNIT_RDRET_TB)

lint-rdret:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_RDRET_RTL) \
	  --top-module fy_rdret
	$(SLANG) +incdir+rtl/common $(UNIT_RDRET_RTL) --top fy_rdret

unit-rdret: $(UNIT_RDRET_BIN)
	@set -e; for run in $(foreach t,$(UNIT_RDRET_TESTS),$(foreach s,$(UNIT_RDRET_SEEDS),$(t):$(s))); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(UNIT_RDRET_DIR)/$$1_$$2.log; \
	  if $(UNIT_RUN_LIMIT) $(UNIT_RDRET_BIN) +test=$$1 +verilator+seed+$$2 > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log; then \
	    echo "unit-rdret $$1 seed $$2: PASS"; \
	  else \
	    tail -n 20 $$log; echo "unit-rdret $$1 seed $$2: FAIL"; exit 1; \
	  fi; \
	done
	@log=$(UNIT_RDRET_DIR)/orphan.log; \
	if $(UNIT_RUN_LIMIT) $(UNIT_RDRET_BIN) +test=orphan +verilator+seed+1 > $$log 2>&1; then \
	  tail -n 20 $$log; echo "unit-rdret orphan: FAIL (run ended clean)"; exit 1; \
	fi; \
	grep -q 'a_return_has_tag failed' $$log || { tail -n 20 $$log; echo "unit-rdret orphan: FAIL"; exit 1; }; \
	echo "unit-rdret orphan flagged by a_return_has_tag: PASS"
