# PERFORMANCE, SWITCH AND REVIEW-CASE TESTS
# These run on the P4 bench binary of dv/tb.mk, which must be included first.
# Each entry is name:seed, with the plusargs of the run in PERF_ARGS_<name>.
# Every run starts from random initial values drawn with the entry's seed, as
# the runs of the test list do.
# The error limit lets a run go on after a device violation or an assertion,
# so the figures are still printed. Any %Error line in the log then fails the
# run, as do the violations counted at its end.
TB_PERF_ENTRIES := perf-seq:1 perf-rand:1 isolation:1 switch:1 switch-loaded:1 switch-rderr:1 \
	switch-clkstop:1 lone-read:1 reset-wbeats:1
TB_PERF_TARGETS := $(foreach e,$(TB_PERF_ENTRIES),top-$(word 1,$(subst :, ,$(e))))
TB_PERF_ARGS := +verilator+error+limit+100000
PERF_ARGS_switch-clkstop := +clk_lock_ns=4000 +clk_gate_lock

.PHONY: $(TB_PERF_TARGETS) tb-perf

# A run passes with a clean exit, a PASS line and no %Error line. The FIGURE
# lines of the log are printed in both cases.
define tb_perf_rule
top-$(1): $(TB_BIN_P4)
	@mkdir -p $(TB_DIR)/logs
	@log=$(TB_DIR)/logs/p4_$(1)_$(2).log; \
	$(TB_RUN_LIMIT) $(TB_BIN_P4) +test=$(1) +seed=$(2) \
	  +verilator+seed+$(2) +verilator+rand+reset+2 $(TB_PERF_ARGS) $(PERF_ARGS_$(1)) > $$$$log 2>&1; code=$$$$?; \
	grep -E '^[0-9. ]+ns FIGURE' $$$$log | sed 's/^[0-9. ]*ns //'; \
	line=$$$$(grep -E '^(PASS|FAIL) top-' $$$$log | tail -n 1); \
	if [ $$$$code -eq 0 ] && echo "$$$$line" | grep -q '^PASS' && ! grep -q '%Error' $$$$log; then \
	  echo "$$$$line (p4)"; \
	else \
	  if grep -q '%Error' $$$$log; then echo "FAIL top-$(1) seed=$(2) (p4): $$$$(grep -m1 '%Error' $$$$log)"; \
	  elif [ -n "$$$$line" ]; then echo "$$$$line (p4)"; \
	  else echo "FAIL top-$(1) seed=$(2) (p4): exit $$$$code, $$$$(grep -m1 -E '%Error|FY_ERROR|Assertion|TIME LIMIT' $$$$log)"; fi; \
	  exit 1; \
	fi
endef
$(foreach e,$(TB_PERF_ENTRIES),$(eval $(call tb_perf_rule,$(word 1,$(subst :, ,$(e))),$(word 2,$(subst :, ,$(e))))))

tb-perf: $(TB_PERF_TARGETS)

TOP_TESTS += $(TB_PERF_TARGETS)

# P3RT FIGURES
# The same rule on the P3RT bench binary, run as top-p3rt-<name>.
TB_PERF_P3RT_ENTRIES := rt-latency:1 rt-budget:1
TB_PERF_P3RT_TARGETS := $(foreach e,$(TB_PERF_P3RT_ENTRIES),top-p3rt-$(word 1,$(subst :, ,$(e))))

.PHONY: $(TB_PERF_P3RT_TARGETS)

define tb_perf_p3rt_rule
top-p3rt-$(1): $(TB_BIN_P3RT)
	@mkdir -p $(TB_DIR)/logs
	@log=$(TB_DIR)/logs/p3rt_$(1)_$(2).log; \
	$(TB_RUN_LIMIT) $(TB_BIN_P3RT) +test=$(1) +seed=$(2) \
	  +verilator+seed+$(2) +verilator+rand+reset+2 $(TB_PERF_ARGS) $(PERF_ARGS_$(1)) > $$$$log 2>&1; code=$$$$?; \
	grep -E '^[0-9. ]+ns FIGURE' $$$$log | sed 's/^[0-9. ]*ns //'; \
	line=$$$$(grep -E '^(PASS|FAIL) top-' $$$$log | tail -n 1); \
	if [ $$$$code -eq 0 ] && echo "$$$$line" | grep -q '^PASS' && ! grep -q '%Error' $$$$log; then \
	  echo "$$$$line (p3rt)"; \
	else \
	  if grep -q '%Error' $$$$log; then echo "FAIL top-$(1) seed=$(2) (p3rt): $$$$(grep -m1 '%Error' $$$$log)"; \
	  elif [ -n "$$$$line" ]; then echo "$$$$line (p3rt)"; \
	  else echo "FAIL top-$(1) seed=$(2) (p3rt): exit $$$$code, $$$$(grep -m1 -E '%Error|FY_ERROR|Assertion|TIME LIMIT' $$$$log)"; fi; \
	  exit 1; \
	fi
endef
$(foreach e,$(TB_PERF_P3RT_ENTRIES),$(eval $(call tb_perf_p3rt_rule,$(word 1,$(subst :, ,$(e))),$(word 2,$(subst :, ,$(e))))))

TOP_TESTS += $(TB_PERF_P3RT_TARGETS)
