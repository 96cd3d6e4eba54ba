# Alford-T2T build

include tools/tools.mk

BUILD ?= build
TOP := af_t2t_top
TOP_F := rtl/af_t2t_top.f
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FILES = $(sort $(wildcard rtl/*.sv rtl/macros/*.sv dv/*/*.sv dv/*/*.svh dv/unit/*/*.sv))
JOBS ?= $(shell nproc)

.PHONY: all ci tools-check lint lint-verilator lint-slang format-check elab test mutants

.DEFAULT_GOAL := all
all: lint elab test

# the CI command
ci: tools-check lint format-check elab test coverage formal mutants

tools-check:
	@$(tools_check)
	@for tool in $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(TOP_F)

# Waiver: the unused_* sinks gather bits that a unit ignores on purpose, which Verilator wants
# named, and slang then reports them as set but never read.
lint-slang:
	$(SLANG) --top $(TOP) -f $(TOP_F) -Weverything -Werror -Wno-unused-but-set-variable -q

# Verible's default style, listing every file it would change
format-check:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "missing tool: $(VERIBLE_FORMAT)"; exit 1; }
	@test -n "$(FORMAT_FILES)" || { echo "format-check: no sources found"; exit 1; }
	@failed=; for file in $(FORMAT_FILES); do \
		$(VERIBLE_FORMAT) --verify --inplace=false $$file >/dev/null 2>&1 || failed="$$failed $$file"; \
	done; \
	test -z "$$failed" || { printf 'not formatted: %s\n' $$failed; exit 1; }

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

# synthesis and layout
include syn/synth.mk
include pnr/pnr.mk

# unit and top-level test fragments, each adding its own targets
include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))
