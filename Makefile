# Alford-T2T build: lint, elab and test run in CI

include tools/tools.mk

BUILD ?= build
TOP := af_t2t_top
TOP_F := rtl/af_t2t_top.f
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)

.PHONY: all ci tools-check lint lint-verilator lint-slang elab test mutants

all: lint elab test

# the CI command
ci: tools-check lint elab test coverage formal mutants

tools-check:
	@$(tools_check)
	@for tool in $(VERILATOR) $(SLANG); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(TOP_F)

# Waiver: the unused_* sinks gather bits that a unit ignores on purpose, which Verilator wants
# named, and slang then reports them as set but never read.
lint-slang:
	$(SLANG) --top $(TOP) -f $(TOP_F) -Weverything -Werror -Wno-unused-but-set-variable -q

elab:
	mkdir -p $(BUILD)/elab
	$(call elab_run,$(TOP),$(TOP_F)) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	cat $(BUILD)/elab/elab.log
	@$(call index_warning_check,$(BUILD)/elab/elab.log) \
		|| { echo "elab: an array read can pass the end of its array"; exit 1; }

test:
	JOBS=$(JOBS) BUILD=$(BUILD) bash dv/run_tests.sh

# every mutant, each against the test named in its row
mutants:
	LISTS=dv/mutants/tests.list JOBS=$(JOBS) BUILD=$(BUILD) bash dv/run_tests.sh

# unit and top-level test fragments, each adding its own targets
include syn/synth.mk
include pnr/pnr.mk
include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))
