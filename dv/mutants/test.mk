# Mutant runs, one target per unit whose own tests pass

MUTANT_UNITS := $(sort $(shell awk -F'\t' 'NR > 1 {print $$2}' dv/mutants/mutants.tsv))

.PHONY: $(addprefix mutants-,$(MUTANT_UNITS))

$(addprefix mutants-,$(MUTANT_UNITS)): mutants-%:
	BUILD=$(BUILD) bash dv/mutants/run.sh $*
