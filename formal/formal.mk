# FORMAL PROOFS
# Every proof runs from its own folder into build/formal/<unit>_<task>, and
# any status but PASS fails the target. A proof listed in
# FORMAL_KNOWN_ISSUES must end in FAIL, which is reported and does not fail
# the target. An undecided or timed-out proof fails in both lists. The proofs
# run FORMAL_JOBS at a time, each writing its own result line, and a proof
# that leaves no result line fails too.
BUILD ?= build
VERILATOR ?= verilator
JOBS ?= 2
SBY ?= sby

FORMAL_DIR := $(abspath $(BUILD))/formal
FORMAL_TIMEOUT ?= 2400
FORMAL_JOBS ?= $(shell nproc 2> /dev/null || echo 2)

# unit or unit:task, see the [tasks] of formal/<unit>/<unit>.sby
FORMAL_PROOFS := sched:bmc_same sched:bmc_apart \
	refresh:free refresh:served refresh:age mapq
FORMAL_KNOWN_ISSUES ?=

FORMAL_SIM_SEEDS ?= 1 2 3
FORMAL_SIM_CYCLES ?= 20000

.PHONY: formal formal-proof formal-sim formal-teeth

# Run one proof. $(1) is the folder holding formal/ and rtl/, $(2) unit,
# $(3) task, $(4) absolute output folder. Sets status to the word sby left,
# or to TIMEOUT or ERROR.
define formal_run
	rm -rf $(4); mkdir -p "$$(dirname $(4))"; \
	( cd $(1)/formal/$(2) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f $(2).sby \
	  -d $(4) $(3) ) < /dev/null > $(4).log 2>&1; \
	rc=$$?; \
	status=$$(cat $(4)/status 2>/dev/null | awk '{ print $$1; exit }'); \
	test $$rc -ne 124 || status=TIMEOUT; \
	test -n "$$status" || status=ERROR
endef

# One proof, named by PROOF=<unit>[:<task>]. Its line goes to
# build/formal/<unit>_<task>.result.
formal-proof:
	@test -n "$(PROOF)" || { echo "formal-proof needs PROOF=<unit>[:<task>]"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@proof=$(PROOF); unit=$${proof%%:*}; task=$${proof#$$unit}; task=$${task#:}; \
	  out=$(FORMAL_DIR)/$$unit$${task:+_$$task}; \
	  rm -f $$out.result; \
	  start=$$(date +%s); \
	  $(call formal_run,$(CURDIR),$$unit,$$task,$$out); \
	  secs=$$(( $$(date +%s) - start )); \
	  known=0; for k in $(FORMAL_KNOWN_ISSUES); do test "$$k" = "$$proof" && known=1; done; \
	  how=$$(awk '/^mode/ { m = $$2 } /^depth/ { d = ", depth " $$2 } \
	    /^\[engines\]/ { getline; e = $$0 } \
	    END { if (m == "prove") m = "unbounded"; print m d ", " e }' $$out/config.sby 2>/dev/null); \
	  if [ "$$status" = PASS ] && [ $$known -eq 0 ]; then result=PASS; \
	  elif [ "$$status" = FAIL ] && [ $$known -eq 1 ]; then result="KNOWN ISSUE (FAIL)"; \
	  else result="FAIL ($$status)"; \
	    grep -E 'failed assertion|ERROR' $$out.log | head -n 10; \
	  fi; \
	  echo "$$proof: $$result ($$how), $$secs s" > $$out.result; \
	  cat $$out.result

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/summary.txt $(FORMAL_DIR)/*.result
	@start=$$(date +%s); \
	printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} \
	  $(MAKE) --no-print-directory formal-proof PROOF={} || true; \
	bad=0; for proof in $(FORMAL_PROOFS); do \
	  unit=$${proof%%:*}; task=$${proof#$$unit}; task=$${task#:}; \
	  result=$(FORMAL_DIR)/$$unit$${task:+_$$task}.result; \
	  if [ ! -s $$result ]; then echo "$$proof: FAIL (no result)" > $$result; fi; \
	  grep -Eq '^[^ ]+: (PASS|KNOWN ISSUE \(FAIL\)) ' $$result || bad=1; \
	  cat $$result >> $(FORMAL_DIR)/summary.txt; \
	done; \
	echo "formal wall time: $$(( $$(date +%s) - start )) s, $(FORMAL_JOBS) at a time" \
	  >> $(FORMAL_DIR)/summary.txt; \
	echo "--- formal summary"; cat $(FORMAL_DIR)/summary.txt; \
	exit $$bad

# Each planted fault must make its proof fail. A fault that no longer
# applies to the sources is an error too.
formal-teeth:
	@mkdir -p $(FORMAL_DIR)/teeth
	@rm -f $(FORMAL_DIR)/teeth/summary.txt
	@grep -v '^#' formal/teeth.txt | while read -r name unit task file script; do \
	  test -n "$$name" || continue; \
	  test "$$task" != - || task=; \
	  copy=$(FORMAL_DIR)/teeth/$$name; \
	  rm -rf $$copy; mkdir -p $$copy; cp -r rtl formal $$copy/; \
	  sed -i "$$script" $$copy/rtl/$$file; \
	  if cmp -s rtl/$$file $$copy/rtl/$$file; then \
	    echo "$$name: FAIL (fault did not apply)" | tee -a $(FORMAL_DIR)/teeth/summary.txt; exit 1; \
	  fi; \
	  $(call formal_run,$$copy,$$unit,$$task,$$copy/run); \
	  if [ "$$status" = FAIL ]; then \
	    failed=$$(grep -o 'failed assertion [^ ]*' $$copy/run.log | head -n 1); \
	    echo "$$name: caught by $$unit$${task:+:$$task} ($$failed)" | tee -a $(FORMAL_DIR)/teeth/summary.txt; \
	  else \
	    echo "$$name: FAIL (proof ended $$status)" | tee -a $(FORMAL_DIR)/teeth/summary.txt; exit 1; \
	  fi; \
	done

# SIMULATION OF THE SAME PROPERTIES
# Each harness runs in Verilator under random legal inputs, with its
# immediate assertions and the concurrent form bound in.
FORMAL_SIM_UNITS := sched refresh mapq

FORMAL_SIM_RTL_sched := rtl/common/fy_pkg.sv rtl/sched/fy_sched_pkg.sv rtl/sched/fy_sched_bank.sv \
	rtl/sched/fy_sched_timing.sv rtl/sched/fy_sched_older.sv rtl/sched/fy_sched_stage1.sv rtl/sched/fy_sched_dir.sv \
	rtl/sched/fy_sched_pick.sv rtl/sched/fy_sched.sv
FORMAL_SIM_RTL_refresh := rtl/common/fy_pkg.sv rtl/refresh/fy_refresh.sv
FORMAL_SIM_RTL_mapq := rtl/common/fy_pkg.sv rtl/common/fy_ram_1r1w.sv rtl/mapq/fy_mapq_alloc.sv \
	rtl/mapq/fy_mapq_age.sv rtl/mapq/fy_mapq_dep.sv rtl/mapq/fy_mapq_urgency.sv rtl/mapq/fy_mapq.sv

define formal_sim_rule
$(FORMAL_DIR)/sim/$(1)/Vfy_formal_$(1)_tb: $(FORMAL_SIM_RTL_$(1)) rtl/common/fy_assert.svh \
	formal/$(1)/fy_formal_$(1).sv formal/$(1)/fy_formal_$(1)_sva.sv formal/$(1)/fy_formal_$(1)_tb.sv
	@mkdir -p $$(@D)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  --build-jobs $(JOBS) -Mdir $$(@D) --top-module fy_formal_$(1)_tb \
	  +incdir+rtl/common $$(filter %.sv,$$^)
endef

$(foreach u,$(FORMAL_SIM_UNITS),$(eval $(call formal_sim_rule,$(u))))

formal-sim: $(foreach u,$(FORMAL_SIM_UNITS),$(FORMAL_DIR)/sim/$(u)/Vfy_formal_$(u)_tb)
	@set -e; for unit in $(FORMAL_SIM_UNITS); do for seed in $(FORMAL_SIM_SEEDS); do \
	  log=$(FORMAL_DIR)/sim/$$unit/seed_$$seed.log; \
	  if $(FORMAL_DIR)/sim/$$unit/Vfy_formal_$${unit}_tb +verilator+seed+$$seed \
	       +cycles=$(FORMAL_SIM_CYCLES) > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
	    echo "formal-sim $$unit seed $$seed: PASS"; \
	  else \
	    tail -n 20 $$log; echo "formal-sim $$unit seed $$seed: FAIL"; exit 1; \
	  fi; \
	done; done
