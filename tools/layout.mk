# Layout on the router, under the stock OpenROAD flow scripts

# the flow runs the router wherever it would run openroad
LAYOUT_EXE = $(shell command -v $(PNR))

layout_tool_check = command -v $(PNR) >/dev/null || { echo "missing tool: $(PNR)"; exit 1; }

# the final report hook sources this file for the wiring fault count
LAYOUT_WIRING_CHECK_TCL := $(abspath tools/wiring_check.tcl)

# $(call layout_flow,ARGS): one call of the flow's Makefile with the router as its executable
layout_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(LAYOUT_EXE) \
	LAYOUT_WIRING_CHECK_TCL=$(LAYOUT_WIRING_CHECK_TCL) $(1)
