# Team tool commands, included by the Makefile

SIM := poppy
SYN := gatesyn
EQV := eqcheck
PNR := laypnr

# $(call sim_run,TOP,FILELIST,SEED,DUT_MODULE,EXTRA)
# random start state in the design under test, assertions on, exits non-zero on $error or a failed assertion
sim_run = $(SIM) sim -f $(2) --top $(1) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# $(call sim_run_x,TOP,FILELIST,SEED,EXTRA): four-state run from X
sim_run_x = $(SIM) sim -f $(2) --top $(1) --seed $(3) $(4)

# $(call sim_dpi,LIB): load a DPI shared object, given without its .so suffix
sim_dpi = -sv_lib $(1)

# $(call sim_define,NAME=VALUE)
sim_define = -D $(1)

# $(call sim_plusarg,NAME=VALUE)
sim_plusarg = +$(1)

# $(call elab_run,TOP,FILELIST): refuses latches, loops, undriven and multiply driven nets
elab_run = $(SYN) lint --top $(1) --rules chip --no-latches -f $(2)

# $(call index_warning_check,LOG): fails on an array read that synthesis finds can pass the end
# of its array, and prints it, because the netlist may then differ from the RTL
index_warning_check = ! grep -F '[SV-276]' $(1)

# every team tool the flow calls must be on PATH
TEAM_TOOLS := $(SIM) $(SYN)
tools_check = for tool in $(TEAM_TOOLS); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# the synthesis tool alone
synth_tool_check = command -v $(SYN) >/dev/null || { echo "missing tool: $(SYN)"; exit 1; }

# $(call synth_run,TOP,FILELIST,SOURCES,OUTDIR,RESET,STAGES): netlist and reports of TOP at one
# corner, from FILELIST without the folder SYNTH_EXCLUDE and from SOURCES, with the inner stages
# for the equivalence check in the folder STAGES if given; SYNTH_LIBS (standard cells first,
# macros last), SYNTH_LEFS, SYNTH_RC, SYNTH_SDC, SYNTH_DONT_USE and SYNTH_THREADS give the rest
synth_run = $(SYN) tools/synth.tcl -top $(1) -out $(4) -sdc $(SYNTH_SDC) \
	$(if $(2),-filelist $(2) -exclude $(SYNTH_EXCLUDE)) $(foreach file,$(3),-source $(file)) \
	$(foreach file,$(SYNTH_LIBS),-lib $(file)) $(foreach file,$(SYNTH_LEFS),-lef $(file)) \
	$(foreach pattern,$(SYNTH_DONT_USE),-dont_use '$(pattern)') $(if $(SYNTH_RC),-rc $(SYNTH_RC)) \
	$(if $(5),-reset $(5)) $(if $(6),-stages $(6)) -threads $(SYNTH_THREADS)

# layout, and the equivalence check with the gate-level runs, each kept apart
include tools/layout.mk
include tools/equiv.mk
