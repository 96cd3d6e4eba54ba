# Layout of the whole design from the synthesized netlist to GDS

LAYOUT_BUILD := $(abspath $(BUILD)/pnr)
LAYOUT_RESULTS := $(LAYOUT_BUILD)/results/asap7/$(TOP)/base
LAYOUT_NETLIST := $(abspath $(SYNTH_BUILD)/$(TOP)/$(TOP).v)
LAYOUT_SDC := $(abspath $(SYNTH_SDC))
NUM_CORES ?= $(shell nproc)

# The flow's synthesis is skipped. Its two results are copied in, and -o keeps make from
# rebuilding them from the flow's own synthesis.
LAYOUT_ARGS = DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(LAYOUT_BUILD) \
	SYNTH_NETLIST_FILES=$(LAYOUT_NETLIST) SDC_FILE=$(LAYOUT_SDC) NUM_CORES=$(NUM_CORES) \
	-o $(LAYOUT_RESULTS)/1_2_yosys.v -o $(LAYOUT_RESULTS)/1_2_yosys.sdc

# The summary goes to a file first, because a pipe into tee would hide the exit status of a run
# that fails sign-off.
layout_summary = python3 pnr/report.py $(LAYOUT_BUILD) > $(LAYOUT_BUILD)/summary.txt; \
	status=$$?; cat $(LAYOUT_BUILD)/summary.txt; exit $$status

.PHONY: pnr pnr-report

pnr:
	@$(layout_tool_check)
	@test -f "$(FLOW_HOME)/Makefile" || { echo "flow scripts not found: set FLOW_HOME"; exit 1; }
	@test -s $(LAYOUT_NETLIST) || { echo "no netlist in $(SYNTH_BUILD)/$(TOP): run make synth first"; exit 1; }
	rm -rf $(LAYOUT_BUILD) && mkdir -p $(LAYOUT_RESULTS)
	cp $(LAYOUT_NETLIST) $(LAYOUT_RESULTS)/1_2_yosys.v
	cp $(LAYOUT_SDC) $(LAYOUT_RESULTS)/1_2_yosys.sdc
	$(call layout_flow,$(LAYOUT_ARGS) finish) > $(LAYOUT_BUILD)/flow.log 2>&1 \
		|| { tail -n 40 $(LAYOUT_BUILD)/flow.log; exit 1; }
	@$(layout_summary)

pnr-report:
	@test -d $(LAYOUT_BUILD) || { echo "no layout in $(LAYOUT_BUILD): run make pnr first"; exit 1; }
	@$(layout_summary)
