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

# Each macro gets its whole halo, and the macros keep 10 um inside the core. With shared halos
# the register files stood 2 um apart along the top edge, under the host TX pins, and detailed
# routing could not reach their pins without spacing faults against their own supply straps.
LAYOUT_MACRO_FENCE = 12 12 358 358
export RTLMP_ARGS = -halo_width $(word 1,$(MACRO_PLACE_HALO)) -halo_height $(word 2,$(MACRO_PLACE_HALO)) \
	-use_full_halo -fence_lx $(word 1,$(LAYOUT_MACRO_FENCE)) -fence_ly $(word 2,$(LAYOUT_MACRO_FENCE)) \
	-fence_ux $(word 3,$(LAYOUT_MACRO_FENCE)) -fence_uy $(word 4,$(LAYOUT_MACRO_FENCE)) \
	-target_util $(PLACE_DENSITY)

# The platform's macros have abstract views only, so their GDS cells stay empty.
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
# The die is fixed rather than taken from a utilization, so that the macro fence above holds. It
# gives 45% of the core to cells and macros.
export DIE_AREA = 0 0 370 370
export CORE_AREA = 2 2 368 368
export PLACE_DENSITY ?= 0.60

# hooks
export PRE_FLOORPLAN_TCL = $(DESIGN_DIR)/hooks/data_pins_only.tcl
export PRE_CTS_TCL = $(DESIGN_DIR)/hooks/time_resets.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/hooks/report_cts.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/hooks/report_final.tcl
