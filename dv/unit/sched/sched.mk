# SCHEDULER UNIT BENCH
UNIT_SCHED_DIR := $(BUILD)/sched
UNIT_SCHED_BIN := $(UNIT_SCHED_DIR)/obj/Vtb_fy_sched
UNIT_SCHED_RTL := rtl/common/fy_pkg.sv rtl/sched/fy_sched_pkg.sv rtl/sched/fy_sched_bank.sv \
	rtl/sched/fy_sched_timing.sv rtl/sched/fy_sched_older.sv rtl/sched/fy_sched_stage1.sv rtl/sched/fy_sched_dir.sv \
	rtl/sched/fy_sched_pick.sv rtl/sched/fy_sched.sv
UNIT_SCHED_RAND_SEEDS ?= 1 2 3
UNIT_SCHED_MIX_SEEDS ?= 1 2 3 4 5 6 7 8
UNIT_SCHED_RESET_SEEDS ?= 1 2 3
UNIT_SCHED_ROWFIGHT_SEEDS ?= 1 2 3 4
UNIT_SCHED_REFRESET_SEEDS ?= 1 2 3
UNIT_SCHED_ALLBANK_SEEDS ?= 1 2 3
UNIT_SCHED_RESET_OPEN_SEEDS ?= 1 2 3


.PHONY: unit-sched lint-sched

$(UNIT_SCHED_BIN): $(UNIT_SCHED_RTL) rtl/common/fy_assert.svh dv/unit/sched/tb_fy_sched.sv
	@mkdir -p $(UNIT_SCHED_DIR)/obj
	$(UNIT_BUILD_LIMIT) $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-WIDTH --build-jobs $(JOBS) -Mdir $(UNIT_SCHED_DIR)/obj --top-module tb_fy_sched \
	  +incdir+rtl/common $(UNIT_SCHED_RTL) dv/unit/sched/tb_fy_sched.sv

lint-sched:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +incdir+rtl/common $(UNIT_SCHED_RTL) \
	  --top-module fy_sched
	$(SLANG) +incdir+rtl/common $(UNIT_SCHED_RTL) --top fy_sched

# Each run must end with TEST PASSED. seq and rand fail below their
# utilization targets, and b2b fails unless one bank takes column commands
# on consecutive cycles. rowfight also fails unless urgent misses to two rows
# of one bank were queued together. prepare fails unless a bank with only
# writes queued is opened before the read phase ends, and refreset unless a
# refresh pending at reset release reaches the PHY in the third cycle.
# admit_act and admit_pre fail unless a request is admitted in the pick
# cycle of an ACT or PRE of its row, and admit_pre also when a read alone in
# its bank waits more than 300 cycles. b2b_winners fails unless one bank
# takes its first and second hit on consecutive cycles, allbank unless PREab
# and REFab from both sources meet queued work, and reset_open unless
# requests reach rows that were open at the reset. act_rcd and dir_c2 fail on
# any missing round. drain_d1 fails unless each drain issues its minimum of
# writes before urgent reads to the same banks go, and drain_d3 unless the
# cycle limit ends a drain of row misses to one bank. The three drain tests
# also fail when a WR is picked while a read urgent at the last turn still
# waits. drain_rt fails when a drain starts while a read of its emulated
# real-time port waits that was queued at the last turn, or admitted after
# it while the port kept asking within the drain cycle limit, and when a
# port that never runs out holds the next drain more than 48 cycles past the
# cycle limit from a turn. refhold fails on a REFpb or REFab in the refresh
# hold below the postpone limit, and on any missing round.
# The optional fourth argument tells runs of one test and seed apart.
define unit_sched_run
	log=$(UNIT_SCHED_DIR)/$(1)_seed$(2)$(4).log; \
	$(UNIT_RUN_LIMIT) $(UNIT_SCHED_BIN) +test=$(1) +seed=$(2) +verilator+seed+$(2) $(3) > $$log 2>&1 \
	  || { tail -n 20 $$log; echo "unit-sched $(1)$(4) seed $(2): FAIL"; exit 1; }; \
	grep -q '^TEST PASSED' $$log || { tail -n 20 $$log; echo "unit-sched $(1)$(4) seed $(2): FAIL"; exit 1; }; \
	grep '^column commands' $$log; \
	echo "unit-sched $(1)$(4) seed $(2): PASS"
endef

unit-sched: $(UNIT_SCHED_BIN)
	@set -e; $(call unit_sched_run,seq,1,+cycles=20000)
	@set -e; for s in $(UNIT_SCHED_RAND_SEEDS); do $(call unit_sched_run,rand,$$s,+cycles=20000); done
	@set -e; $(call unit_sched_run,seqrand,1,+cycles=20000)
	@set -e; $(call unit_sched_run,b2b,1,+cycles=5000)
	@set -e; for s in $(UNIT_SCHED_MIX_SEEDS); do $(call unit_sched_run,mix,$$s,+cycles=30000); done
	@set -e; for s in $(UNIT_SCHED_RESET_SEEDS); do $(call unit_sched_run,reset,$$s,+cycles=20000); done
	@set -e; for s in $(UNIT_SCHED_ROWFIGHT_SEEDS); do $(call unit_sched_run,rowfight,$$s,+cycles=20000); done
	@set -e; $(call unit_sched_run,rowfight,5,+cycles=20000 +queue_wait=64)
	@set -e; $(call unit_sched_run,prepare,1,+cycles=2000)
	@set -e; for s in $(UNIT_SCHED_REFRESET_SEEDS); do $(call unit_sched_run,refreset,$$s,+cycles=20000); done
	@set -e; $(call unit_sched_run,admit_act,1,+cycles=20000)
	@set -e; $(call unit_sched_run,admit_pre,1,+cycles=2000)
	@set -e; $(call unit_sched_run,b2b_winners,1,+cycles=5000)
	@set -e; for sp in 0 1 2; do $(call unit_sched_run,act_rcd,1,+cycles=2000 +sp=$$sp,_sp$$sp); done
	@set -e; for s in $(UNIT_SCHED_ALLBANK_SEEDS); do $(call unit_sched_run,allbank,$$s,+cycles=20000); done
	@set -e; for s in $(UNIT_SCHED_RESET_OPEN_SEEDS); do $(call unit_sched_run,reset_open,$$s,+cycles=20000); done
	@set -e; $(call unit_sched_run,dir_c2,1,+cycles=2000)
	@set -e; $(call unit_sched_run,drain_d1,1,+cycles=3000)
	@set -e; $(call unit_sched_run,drain_d2,1,+cycles=6000)
	@set -e; $(call unit_sched_run,drain_d3,1,+cycles=3000)
	@set -e; $(call unit_sched_run,drain_rt,1,+cycles=6000)
	@set -e; $(call unit_sched_run,refhold,1,+cycles=20000)
