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

# every team tool the flow calls must be on PATH
TEAM_TOOLS := $(SIM) $(SYN)
tools_check = for tool in $(TEAM_TOOLS); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
