# MUTANTS
# Runs the table rows of the units in MUTANT_UNITS, each on a copy under
# build/mutants. A unit is listed once its own tests pass.
MUTANT_UNITS ?=
MUTANT_JOBS ?= 4

.PHONY: mutants

mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "mutants: MUTANT_UNITS is empty"; exit 1; }
	MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh $(MUTANT_UNITS)
