# Rumur models of request ordering. Outputs go to build/model at the repository root.

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MODEL_DIR := $(ROOT)/model
BUILD := $(ROOT)/build/model
MUTANT_BUILD := $(BUILD)/mutants

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODEL_LIBS := -lpthread
RUMUR_FLAGS := --threads 1

MODELS := ordering_messages ordering_pipeline

# The message model ends in an idle rule once all work is done, so any state
# without an enabled rule is a deadlock. The pipeline model always has an idle
# cycle, so a state whose only moves are idle cycles is the deadlock.
DEADLOCK_ordering_messages := stuck
DEADLOCK_ordering_pipeline := stuttering

.PHONY: all model $(addprefix run-,$(MODELS)) teeth clean
.SECONDARY:

all: $(addprefix run-,$(MODELS))

model: all

$(BUILD) $(MUTANT_BUILD):
	mkdir -p $@

# BUILD AND RUN
$(BUILD)/%.c: $(MODEL_DIR)/%.m | $(BUILD)
	@command -v $(RUMUR) > /dev/null || { echo "$(RUMUR) not found, install the Debian package rumur"; exit 1; }
	$(RUMUR) $(RUMUR_FLAGS) --deadlock-detection $(DEADLOCK_$*) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< $(MODEL_LIBS)

# A run passes only if the verifier exits cleanly and says that it found no error.
$(addprefix run-,$(MODELS)): run-%: $(BUILD)/%.bin
	@echo "checking $*"
	@start=$$(date +%s); \
	status=0; $< > $(BUILD)/$*.log 2>&1 || status=$$?; \
	end=$$(date +%s); \
	echo "$$((end - start)) s" > $(BUILD)/$*.time; \
	grep -A2 '^State Space Explored' $(BUILD)/$*.log | tail -1; \
	echo "	wall time $$((end - start)) s"; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found\.' $(BUILD)/$*.log; then \
	  grep -B1 -A3 '^Status' $(BUILD)/$*.log; \
	  grep -E 'failed|deadlock|not hit|violated|error' $(BUILD)/$*.log | head -5; \
	  echo "FAIL $* (exit $$status, log $(BUILD)/$*.log)"; \
	  exit 1; \
	fi; \
	echo "PASS $*"

# DELIBERATE RULE REMOVALS
# Each mutant is a copy of a model with one ordering rule switched off, and
# with some properties deleted to show that the ones behind them also fail.
# The mutant passes when its verifier fails with the expected message. These
# runs are not part of the default target.
DROP_VALID := -e '/^invariant "an entry waits only on valid entries"/,/^$$/d'
DROP_OLDER := -e '/^invariant "an entry waits only on older entries"/,/^$$/d'
DROP_CYCLE := -e '/^invariant "no cycle of dependencies"/,/^$$/d'
DROP_MOVE := -e '/^invariant "a waiting entry can always move"/,/^$$/d'
DROP_PASS := -e 's/assert "write passes an older read of its address" queue\[i\].expect >= 1;/-- dropped/'
DROP_B := -e '/^invariant "B only for a write in the queue"/,/^$$/d'
DROP_QUEUE_ORDER := -e '/assert "read did not see the write ahead of it in the queue"/,/rob\[p\]\[s\]\.data = tx\[t\]\.expect;/d'
DROP_PROGRESS := -e '/^invariant "some rule moves accepted work"/,/^$$/d'
DROP_TAGS := -e '/^invariant "tag and PHY FIFOs agree"/,/^$$/d'

MASK_OFF := -e 's/MASK_LEAVING: true;/MASK_LEAVING: false;/'
PIPE_RETRY_OFF := -e 's/READ_HELD_TO_RETRY: true;/READ_HELD_TO_RETRY: false;/'

MUTANTS := \
  pipe_mask_valid pipe_mask_cycle pipe_mask_stuck pipe_mask_live \
  pipe_retry_pass pipe_retry_data pipe_wdb_delay1 pipe_wdb_delay2 \
  msg_b_early msg_b_early_data msg_retry msg_retry_coherence msg_retry_hold \
  msg_switch_progress msg_switch_stuck msg_switch_data \
  msg_raw msg_war msg_waw msg_rob_order

pipe_mask_valid_MODEL := ordering_pipeline
pipe_mask_valid_DEADLOCK := stuttering
pipe_mask_valid_SED := $(MASK_OFF)
pipe_mask_valid_EXPECT := invariant "an entry waits only on valid entries" failed

pipe_mask_cycle_MODEL := ordering_pipeline
pipe_mask_cycle_DEADLOCK := off
pipe_mask_cycle_SED := $(MASK_OFF) $(DROP_VALID) $(DROP_OLDER) $(DROP_MOVE)
pipe_mask_cycle_EXPECT := invariant "no cycle of dependencies" failed

pipe_mask_stuck_MODEL := ordering_pipeline
pipe_mask_stuck_DEADLOCK := stuttering
pipe_mask_stuck_SED := $(MASK_OFF) $(DROP_VALID) $(DROP_OLDER) $(DROP_CYCLE) $(DROP_MOVE)
pipe_mask_stuck_EXPECT := deadlock

pipe_mask_live_MODEL := ordering_pipeline
pipe_mask_live_DEADLOCK := off
pipe_mask_live_SED := $(MASK_OFF) $(DROP_VALID) $(DROP_OLDER) $(DROP_CYCLE) $(DROP_MOVE)
pipe_mask_live_EXPECT := liveness property "the queue can always drain" violated

pipe_retry_pass_MODEL := ordering_pipeline
pipe_retry_pass_DEADLOCK := stuttering
pipe_retry_pass_SED := $(PIPE_RETRY_OFF)
pipe_retry_pass_EXPECT := write passes an older read of its address

pipe_retry_data_MODEL := ordering_pipeline
pipe_retry_data_DEADLOCK := stuttering
pipe_retry_data_SED := $(PIPE_RETRY_OFF) $(DROP_PASS)
pipe_retry_data_EXPECT := read data is not the latest older write

pipe_wdb_delay1_MODEL := ordering_pipeline
pipe_wdb_delay1_DEADLOCK := stuttering
pipe_wdb_delay1_SED := -e 's/WDB_READ_DELAY: 0;/WDB_READ_DELAY: 1;/'
pipe_wdb_delay1_EXPECT := WDB read collides with the write of a new entry

pipe_wdb_delay2_MODEL := ordering_pipeline
pipe_wdb_delay2_DEADLOCK := stuttering
pipe_wdb_delay2_SED := -e 's/WDB_READ_DELAY: 0;/WDB_READ_DELAY: 2;/'
pipe_wdb_delay2_EXPECT := WDB entry rewritten before its read

msg_b_early_MODEL := ordering_messages
msg_b_early_DEADLOCK := stuck
msg_b_early_SED := -e 's/B_AT_ADMISSION: true;/B_AT_ADMISSION: false;/'
msg_b_early_EXPECT := invariant "B only for a write in the queue" failed

msg_b_early_data_MODEL := ordering_messages
msg_b_early_data_DEADLOCK := stuck
msg_b_early_data_SED := $(msg_b_early_SED) $(DROP_B)
msg_b_early_data_EXPECT := read missed an acknowledged write

msg_retry_MODEL := ordering_messages
msg_retry_DEADLOCK := stuck
msg_retry_SED := $(PIPE_RETRY_OFF)
msg_retry_EXPECT := read did not see the write ahead of it in the queue

msg_retry_coherence_MODEL := ordering_messages
msg_retry_coherence_DEADLOCK := stuck
msg_retry_coherence_SED := $(PIPE_RETRY_OFF) $(DROP_QUEUE_ORDER)
msg_retry_coherence_EXPECT := read of an ID returned an older write than the read before it

msg_retry_hold_MODEL := ordering_messages
msg_retry_hold_DEADLOCK := stuck
msg_retry_hold_SED := $(PIPE_RETRY_OFF) -e 's/ERRORS_ONLY_IN_HOLD: false;/ERRORS_ONLY_IN_HOLD: true;/'
msg_retry_hold_EXPECT := read did not see the write ahead of it in the queue

msg_switch_progress_MODEL := ordering_messages
msg_switch_progress_DEADLOCK := stuck
msg_switch_progress_SED := -e 's/SWITCH_WAITS_FOR_READS: true;/SWITCH_WAITS_FOR_READS: false;/'
msg_switch_progress_EXPECT := invariant "some rule moves accepted work" failed

msg_switch_stuck_MODEL := ordering_messages
msg_switch_stuck_DEADLOCK := stuck
msg_switch_stuck_SED := $(msg_switch_progress_SED) $(DROP_PROGRESS) $(DROP_TAGS)
msg_switch_stuck_EXPECT := deadlock

msg_switch_data_MODEL := ordering_messages
msg_switch_data_DEADLOCK := off
msg_switch_data_SED := $(msg_switch_progress_SED) $(DROP_PROGRESS) $(DROP_TAGS)
msg_switch_data_EXPECT := read did not see the write ahead of it in the queue

msg_raw_MODEL := ordering_messages
msg_raw_DEADLOCK := stuck
msg_raw_SED := -e 's/DEP_READ_AFTER_WRITE: true;/DEP_READ_AFTER_WRITE: false;/'
msg_raw_EXPECT := read did not see the write ahead of it in the queue

msg_war_MODEL := ordering_messages
msg_war_DEADLOCK := stuck
msg_war_SED := -e 's/DEP_WRITE_AFTER_READ: true;/DEP_WRITE_AFTER_READ: false;/'
msg_war_EXPECT := read did not see the write ahead of it in the queue

msg_waw_MODEL := ordering_messages
msg_waw_DEADLOCK := stuck
msg_waw_SED := -e 's/DEP_WRITE_AFTER_WRITE: true;/DEP_WRITE_AFTER_WRITE: false;/'
msg_waw_EXPECT := read did not see the write ahead of it in the queue

msg_rob_order_MODEL := ordering_messages
msg_rob_order_DEADLOCK := stuck
msg_rob_order_SED := -e 's/ROB_ID_ORDER: true;/ROB_ID_ORDER: false;/'
msg_rob_order_EXPECT := R out of order within its ID

.PHONY: $(addprefix mutant-,$(MUTANTS))

teeth: | $(MUTANT_BUILD)
	@pass=0; fail=0; \
	for m in $(MUTANTS); do \
	  if $(MAKE) --no-print-directory -s mutant-$$m; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "teeth: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

$(addprefix mutant-,$(MUTANTS)): mutant-%: | $(MUTANT_BUILD)
	@sed $($*_SED) $(MODEL_DIR)/$($*_MODEL).m > $(MUTANT_BUILD)/$*.m
	@if cmp -s $(MODEL_DIR)/$($*_MODEL).m $(MUTANT_BUILD)/$*.m; then \
	  echo "FAIL $*: the edit did not apply"; exit 1; \
	fi
	@$(RUMUR) $(RUMUR_FLAGS) --quiet --deadlock-detection $($*_DEADLOCK) \
	  --output $(MUTANT_BUILD)/$*.c $(MUTANT_BUILD)/$*.m
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(MUTANT_BUILD)/$*.bin $(MUTANT_BUILD)/$*.c $(MODEL_LIBS)
	@status=0; $(MUTANT_BUILD)/$*.bin > $(MUTANT_BUILD)/$*.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] && grep -qF '$($*_EXPECT)' $(MUTANT_BUILD)/$*.log; then \
	  echo 'PASS $*: caught, $($*_EXPECT)'; \
	else \
	  echo 'FAIL $*: expected $($*_EXPECT)'; \
	  echo "	exit $$status, log $(MUTANT_BUILD)/$*.log"; \
	  exit 1; \
	fi

clean:
	rm -rf $(BUILD)
