# REFRESH TIMER AND CREDIT
# A run passes only when it prints TEST PASSED.
UNIT_REFRESH_DIR := $(BUILD)/qos/refresh
UNIT_REFRESH_RTL := rtl/common/fy_pkg.sv rtl/refresh/fy_refresh.sv
UNIT_REFRESH_TB := dv/unit/refresh/tb_fy_refresh.sv
UNIT_REFRESH_BIN := $(UNIT_REFRESH_DIR)/obj/Vtb_fy_refresh
UNIT_REFRESH_SEEDS ?= 1 2 3 4
UNIT_REFRESH_TESTS := postpone reset hold limit

.PHONY: unit-refresh

$(UNIT_REFRESH_BIN): $(UNIT_REFRESH_RTL) rtl/common/fy_assert.svh $(UNIT_REFRESH_TB)
	@mkdir -p $(UNIT_REFRESH_DIR)/obj
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --no-sched-zero-delay --timescale 1ps/1ps --assert \
	  --x-assign unique --x-initial unique \
	  --build-jobs $(JOBS) -Mdir $(UNIT_REFRESH_DIR)/obj --top-module tb_fy_refresh \
	  +incdir+rtl/common $(UNIT_REFRESH_RTL) $(UNIT_REFRESH_TB)

unit-refresh: $(UNIT_REFRESH_BIN)
	@set -e; for run in $(foreach s,$(UNIT_REFRESH_SEEDS),random:$(s)) \
	  $(foreach t,$(UNIT_REFRESH_TESTS),$(t):1 $(t):2); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(UNIT_REFRESH_DIR)/$$1_$$2.log; \
	  if $(UNIT_RUN_LIMIT) $(UNIT_REFRESH_BIN) +test=$$1 +verilator+seed+$$2 > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log; then \
	    echo "unit-refresh $$1 seed $$2: PASS"; \
	  else \
	    tail -n 20 $$log; echo "unit-refresh $$1 seed $$2: FAIL"; exit 1; \
	  fi; \
	done
