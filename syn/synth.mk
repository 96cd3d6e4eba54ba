# Synthesis of the whole design and of each unit at the slow corner

SYNTH_BUILD := $(BUILD)/synth
SYNTH_MAKEFILE := $(firstword $(MAKEFILE_LIST))
SYNTH_SDC := syn/af_t2t.sdc
SYNTH_EXCLUDE := rtl/macros
SYNTH_THREADS ?= 2
SYNTH_RESET := rst_n
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7

# slow corner (WC, RVT), then the macros the RAM wrappers place
SYNTH_MACROS := fakeram7_256x256 fakeram_256x128 fakeregfile_128x64
SYNTH_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LIBS := $(addprefix $(ASAP7_PLATFORM)/lib/NLDM/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
	$(foreach macro,$(SYNTH_MACROS),$(ASAP7_PLATFORM)/lib/NLDM/$(macro).lib)
SYNTH_LEFS := $(ASAP7_PLATFORM)/lef/asap7_tech_1x_201209.lef \
	$(ASAP7_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach macro,$(SYNTH_MACROS),$(ASAP7_PLATFORM)/lef/$(macro).lef)
SYNTH_RC := $(ASAP7_PLATFORM)/setRC.tcl

# the platform's own list, to ease congestion
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# every module file but the top is a unit, and packages are read first
SYNTH_PACKAGES := rtl/af_pkg.sv $(filter-out rtl/af_pkg.sv,$(wildcard rtl/af_*_pkg.sv))
SYNTH_MODULE_FILES := $(filter-out $(SYNTH_PACKAGES) rtl/$(TOP).sv,$(wildcard rtl/af_*.sv))
SYNTH_UNITS := $(basename $(notdir $(SYNTH_MODULE_FILES)))
SYNTH_UNIT_SOURCES := $(SYNTH_PACKAGES) $(SYNTH_MODULE_FILES)

.PHONY: synth synth-units synth-summary $(addprefix synth-unit-,$(SYNTH_UNITS))

# $(call synth_finish,OUTDIR,TOP): a run counts only with a netlist and a worst slack
synth_finish = test -s $(1)/$(2).v && test -s $(1)/timing.rpt \
	&& grep -Eq '^worst_slack_ps -?[0-9]' $(1)/result.txt \
	|| { echo "synthesis of $(1) gave no netlist or no worst slack"; exit 1; }; \
	$(call index_warning_check,$(1)/synth.log) \
	|| { echo "synthesis of $(1): an array read can pass the end of its array"; exit 1; }

synth_platform_check = test -d "$(ASAP7_PLATFORM)/lib/NLDM" \
	|| { echo "ASAP7 platform not found: set FLOW_HOME or ASAP7_PLATFORM"; exit 1; }

synth:
	@$(synth_tool_check)
	@$(synth_platform_check)
	rm -rf $(SYNTH_BUILD)/$(TOP) && mkdir -p $(SYNTH_BUILD)/$(TOP)
	$(call synth_run,$(TOP),$(TOP_F),,$(SYNTH_BUILD)/$(TOP),$(SYNTH_RESET),$(SYNTH_BUILD)/$(TOP)/stages) \
		> $(SYNTH_BUILD)/$(TOP)/synth.log 2>&1 \
		|| { tail -n 40 $(SYNTH_BUILD)/$(TOP)/synth.log; exit 1; }
	@$(call synth_finish,$(SYNTH_BUILD)/$(TOP),$(TOP))
	@cat $(SYNTH_BUILD)/$(TOP)/result.txt

# a unit without an rst_n port names no reset
synth_unit_reset = $(if $(shell grep -lE 'input +logic +rst_n\b' rtl/$(1).sv),$(SYNTH_RESET))

$(addprefix synth-unit-,$(SYNTH_UNITS)): synth-unit-%:
	@$(synth_tool_check)
	@$(synth_platform_check)
	rm -rf $(SYNTH_BUILD)/unit/$* && mkdir -p $(SYNTH_BUILD)/unit/$*
	$(call synth_run,$*,,$(SYNTH_UNIT_SOURCES),$(SYNTH_BUILD)/unit/$*,$(call synth_unit_reset,$*)) \
		> $(SYNTH_BUILD)/unit/$*/synth.log 2>&1 \
		|| { tail -n 40 $(SYNTH_BUILD)/unit/$*/synth.log; exit 1; }
	@$(call synth_finish,$(SYNTH_BUILD)/unit/$*,$*)

# each unit alone, then the table; a failed unit is listed and fails the target at the end
synth-units:
	@failed=; for unit in $(SYNTH_UNITS); do \
		$(MAKE) --no-print-directory -f $(SYNTH_MAKEFILE) synth-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory -f $(SYNTH_MAKEFILE) synth-summary; \
	test -z "$$failed" || { echo "synthesis failed for:$$failed"; exit 1; }

synth-summary:
	@mkdir -p $(SYNTH_BUILD)
	@bash syn/summary.sh $(SYNTH_BUILD) $(TOP) $(SYNTH_UNITS) > $(SYNTH_BUILD)/summary.txt
	@cat $(SYNTH_BUILD)/summary.txt
include syn/equiv.mk
