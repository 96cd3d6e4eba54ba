# Alford-T2T layout settings for the OpenROAD flow scripts

export PLATFORM = asap7
export DESIGN_NAME = af_t2t_top
export DESIGN_NICKNAME = af_t2t_top
export FLOW_VARIANT = base

# The netlist and constraints come from synthesis. pnr.mk passes SYNTH_NETLIST_FILES and SDC_FILE
# and places both where the flow looks for them, so the flow's own synthesis never runs.

# RVT cells only, with the dont-use list of synthesis
export ASAP7_USE_VT = RVT

# timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
LAYOUT_MACROS = fakeram7_256x256 fakeram_256x128 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2

# The macros are placed by hand. The macro placer put register files side by side with shared
# halos, each pin edge 4 um from the back of the next, and detailed routing left spacing faults
# against their own supply straps there. Its result changed with the netlist.
export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macro_placement.tcl

# The platform's macros have abstract views only, so their GDS cells stay empty.
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
# The die is fixed rather than taken from a utilization, so that the macro placement holds. It
# gives 45% of the core to cells and macros.
export DIE_AREA = 0 0 370 370
export CORE_AREA = 2 2 368 368
export PLACE_DENSITY ?= 0.60

# The repairs before routing aim 20% below the slew limit. Detours of detailed routing in the
# trigger table's channels otherwise left drivers up to 68 ps over the 320 ps limit at WC.
export SLEW_MARGIN = 20

# hooks
export PRE_FLOORPLAN_TCL = $(DESIGN_DIR)/hooks/data_pins_only.tcl
export PRE_CTS_TCL = $(DESIGN_DIR)/hooks/time_resets.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/hooks/report_cts.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/hooks/report_final.tcl
