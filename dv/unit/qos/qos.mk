# ADMISSION ARBITERS AND REGULATORS
# Each variant's port count gets its own build. A run passes only when it
# prints TEST PASSED, so a crash or a missing line fails the target.
UNIT_QOS_DIR := $(BUILD)/qos
UNIT_QOS_RTL := rtl/common/fy_pkg.sv rtl/qos/fy_qos_bucket.sv rtl/qos/fy_qos_arb.sv rtl/qos/fy_qos.sv
UNIT_QOS_TB := dv/unit/qos/tb_fy_qos.sv
UNIT_QOS_SEEDS ?= 1 2 3 4
UNIT_QOS_P4_TESTS := reset share_ch0 share_both share_space share_regulated weights starve \
	starve_tight urgent_share over_margin
UNIT_QOS_P3RT_TESTS := reset weights starve starve_tight rt_over_budget rt_rate rt_share \
	rt_space_wait rt_any_deadline

.PHONY: unit-qos

# p4 has no real-time port, p3rt has it as port 2
UNIT_QOS_PARAMS_p4 := -GNUM_PORTS=4 -GRT_PORT=4
UNIT_QOS_PARAMS_p3rt := -GNUM_PORTS=3 -GRT_PORT=2

$(UNIT_QOS_DIR)/%/Vtb_fy_qos: $(UNIT_QOS_RTL) rtl/common/fy_assert.svh $(UNIT_QOS_TB)
	@mkdir -p $(UNIT_QOS_DIR)/$*
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --no-sched-zero-delay --timescale 1ps/1ps --assert \
	  --x-assign unique --x-initial unique \
	  --build-jobs $(JOBS) -Mdir $(UNIT_QOS_DIR)/$* --top-module tb_fy_qos $(UNIT_QOS_PARAMS_$*) \
	  +incdir+rtl/common $(UNIT_QOS_RTL) $(UNIT_QOS_TB)

unit-qos: $(UNIT_QOS_DIR)/p4/Vtb_fy_qos $(UNIT_QOS_DIR)/p3rt/Vtb_fy_qos
	@set -e; for run in $(foreach s,$(UNIT_QOS_SEEDS),p4:random:$(s) p3rt:random:$(s)) \
	  $(foreach t,$(UNIT_QOS_P4_TESTS),p4:$(t):1) $(foreach t,$(UNIT_QOS_P3RT_TESTS),p3rt:$(t):1); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(UNIT_QOS_DIR)/$$1_$$2_$$3.log; \
	  if $(UNIT_RUN_LIMIT) $(UNIT_QOS_DIR)/$$1/Vtb_fy_qos +test=$$2 +verilator+seed+$$3 > $$log 2>&1 && \
	     grep -q '^TEST PASSED' $$log; then \
	    echo "unit-qos $$1 $$2 seed $$3: PASS"; \
	  else \
	    tail -n 20 $$log; echo "unit-qos $$1 $$2 seed $$3: FAIL"; exit 1; \
	  fi; \
	done
