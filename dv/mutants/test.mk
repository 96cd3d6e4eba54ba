# Mutant runs, one target per unit whose own tests pass

MUTANT_UNITS := $(sort $(shell awk -F'\t' 'NR > 1 {print $$2}' dv/mutants/mutants.tsv))
TOP_TESTS := $(filter-out test-top-selftest,$(shell awk '$$2 != "xfail" {print $$1}' dv/tb/tests.list))

.PHONY: test-top-all $(addprefix mutants-,$(MUTANT_UNITS))

# every passing top-level test, the target that top-tested units' mutants run against
test-top-all: $(TOP_TESTS)

$(addprefix mutants-,$(MUTANT_UNITS)): mutants-%:
	BUILD=$(BUILD) bash dv/mutants/run.sh $*
