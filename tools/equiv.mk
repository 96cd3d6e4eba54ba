# Equivalence check and gate-level simulation commands, included by tools.mk

# $(call eqv_reference,TOP,OUT,LIBS,SOURCES): the RTL as the reference of the check, with the
# cells of LIBS (the macros) kept as instances that the check compares at their pins
eqv_reference = $(SYN) ref --top $(1) $(foreach file,$(3),--lib $(file)) -o $(2) \
	--findings $(2).findings $(4)

# $(call eqv_run,JOB): exit 0 is a proof, 1 a difference, 2 no answer and 3 to 5 a refusal
eqv_run = $(EQV) --config $(1)

eqv_comma := ,
eqv_space := $(subst ,, )

# $(call eqv_job,TOP,LIBS,HINTS,WALL_S,THREADS): the job file on stdout, for a folder that holds
# in/ref.v and in/net.v. An x of the reference (a read past the end of an array) may take any
# value, because synthesis is free to pick one. Registers are matched freely, so the rule against
# pulses on clocks and clears is off: it wants the reset synchronizer paired, which free matching
# does not do.
eqv_job = printf '%s\n' \
	"input_paths:" \
	"  - ['in/ref.v', 'in/ref.v.boxes']" \
	"  - ['in/net.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(1)'" \
	"verilog_design2_top: '$(1)'" \
	"liberty_files: [$(subst $(eqv_space),$(eqv_comma) ,$(foreach file,$(2),'$(file)'))]" \
	"mode: replace" \
	"golden_x: dont_care" \
	"coarse_cells: true" \
	"clock: ['clk']" \
	"control_rule: off" \
	$(if $(3),"hints: ['$(3)']") \
	"report_json: 'report.json'" \
	"log_file: 'eqcheck.log'" \
	"budget_wall_s: $(4)" \
	"threads: $(5)"

# the verdict and what the tool found
eqv_summary = grep -E 'Verdict|Found difference|diagnosis' $(1) | tail -n 5

# $(call gls_run,TOP,FILELIST,SEED,EXTRA): a netlist with the cell models, in four states from X,
# with specify paths and timing checks off
gls_run = $(SIM) sim -f $(2) --top $(1) --seed $(3) -nospecify $(4)

# the equivalence targets under the tool's own name
.PHONY: eqcheck eqcheck-synth
eqcheck-synth: equiv-synth
eqcheck: equiv
