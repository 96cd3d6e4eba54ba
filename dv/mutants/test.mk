# Mutant runs, one target per unit whose own tests pass
.PHONY: mutants-trigger_table

mutants-trigger_table:
	BUILD=$(BUILD) bash dv/mutants/run.sh trigger_table
