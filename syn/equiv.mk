# Equivalence of the synthesized and routed netlists with the RTL

EQV_BUILD := $(BUILD)/equiv
EQV_WALL_S ?= 3600
EQV_THREADS ?= 4
ROUTED_NETLIST ?= $(BUILD)/pnr/results/asap7/$(TOP)/base/6_final.v
SYNTH_NETLIST := $(SYNTH_BUILD)/$(TOP)/$(TOP).v
SYNTH_STAGES := $(SYNTH_BUILD)/$(TOP)/stages

# the RTL as synthesis reads it, with the macros left as boxes
EQV_SOURCES := $(filter-out $(SYNTH_EXCLUDE)/%,$(shell grep -Ev '^[[:space:]]*(#|//|$$)' $(TOP_F)))
EQV_MACRO_LIBS := $(foreach macro,$(SYNTH_MACROS),$(ASAP7_PLATFORM)/lib/NLDM/$(macro).lib)

.PHONY: equiv equiv-synth

equiv_tool_check = command -v $(EQV) >/dev/null || { echo "missing tool: $(EQV)"; exit 1; }

# $(call equiv_job_run,NAME,NETLIST,STAGES): the check in build/equiv/NAME, where the tool
# runs with its inputs one folder below, copied rather than linked; it passes only on a proof
equiv_job_run = \
	rm -rf $(EQV_BUILD)/$(1) && mkdir -p $(EQV_BUILD)/$(1)/in && \
	{ $(call eqv_reference,$(TOP),$(EQV_BUILD)/$(1)/in/ref.v,$(EQV_MACRO_LIBS),$(EQV_SOURCES)) \
		> $(EQV_BUILD)/$(1)/reference.log 2>&1 || { cat $(EQV_BUILD)/$(1)/reference.log; exit 1; }; } && \
	cp $(2) $(EQV_BUILD)/$(1)/in/net.v && \
	$(if $(3),cp -r $(3) $(EQV_BUILD)/$(1)/in/stages &&) \
	$(call eqv_job,$(TOP),$(SYNTH_LIBS),$(if $(3),in/stages),$(EQV_WALL_S),$(EQV_THREADS)) \
		> $(EQV_BUILD)/$(1)/job.yaml && \
	cd $(EQV_BUILD)/$(1) && start=$$(date +%s) && \
	{ $(call eqv_run,job.yaml) > run.log 2>&1; status=$$?; \
	  echo $$(( $$(date +%s) - start )) > wall_s; \
	  echo "$$status" > status; $(call eqv_summary,run.log); \
	  echo "equivalence $(1): exit $$status after $$(cat wall_s) s (log $(EQV_BUILD)/$(1)/run.log)"; \
	  test $$status -eq 0; }

equiv_checks = $(synth_tool_check); $(equiv_tool_check); $(synth_platform_check)

equiv-synth:
	@$(equiv_checks)
	@test -s $(SYNTH_NETLIST) && test -d $(SYNTH_STAGES) \
		|| { echo "equivalence: no synthesized netlist with its stages (run make synth)"; exit 1; }
	@$(call equiv_job_run,synth,$(abspath $(SYNTH_NETLIST)),$(abspath $(SYNTH_STAGES)))

equiv:
	@$(equiv_checks)
	@test -s $(ROUTED_NETLIST) \
		|| { echo "equivalence: no routed netlist at $(ROUTED_NETLIST) (run the layout, or give ROUTED_NETLIST=)"; exit 1; }
	@$(call equiv_job_run,routed,$(abspath $(ROUTED_NETLIST)),$(if $(wildcard $(SYNTH_STAGES)),$(abspath $(SYNTH_STAGES))))
