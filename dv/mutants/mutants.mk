# MUTANTS
# Runs the table rows of the units in MUTANT_UNITS, each on a copy under
# build/mutants. A unit is listed once its own tests pass.
MUTANT_UNITS ?=
MUTANT_JOBS ?= 4

.PHONY: mutants

mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "mutants: MUTANT_UNITS is empty"; exit 1; }
	MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh $(MUTANT_UNITS)

# EQUIVALENCE PROOFS
# Each row listed in MUTANT_EQUIV has a proof in formal/mutants/mutants.sby
# that its mutant and the design give the same outputs. Any status but PASS
# fails the target.
MUTANT_EQUIV := m30 m40 m44

.PHONY: mutant-equiv

mutant-equiv:
	@bad=0; for id in $(MUTANT_EQUIV); do \
	  $(MAKE) --no-print-directory formal-proof PROOF=mutants:$$id; \
	  grep -q "^mutants:$$id: PASS " $(FORMAL_DIR)/mutants_$$id.result 2> /dev/null || bad=1; \
	done; \
	exit $$bad
