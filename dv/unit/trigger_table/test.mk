# Trigger table unit tests
include dv/unit/unit.mk
TT_DIR := dv/unit/trigger_table
TT_BUILD = $(BUILD)/table
TT_SOURCES := rtl/af_pkg.sv rtl/macros/fakeram7_256x256.sv rtl/macros/fakeram_256x128.sv \
  rtl/af_ram_sp.sv rtl/af_trigger_table.sv $(TT_DIR)/tt_model.sv $(TT_DIR)/tb_trigger_table.sv
TT_SEED ?= 1

.PHONY: test-table-directed test-table-random-1 test-table-random-2 test-table-random-3

$(TT_BUILD)/tb.f: $(TT_SOURCES)
	$(call unit_filelist,$(TT_SOURCES))

# $(call tt_run,NAME,SEED,PLUSARGS)
tt_run = $(call unit_run,$(TT_BUILD),tb_trigger_table,$(1),$(2),af_trigger_table,$(3),3)

test-table-directed: $(TT_BUILD)/tb.f
	$(call tt_run,directed,$(TT_SEED),$(call sim_plusarg,test=directed))

test-table-random-1: $(TT_BUILD)/tb.f
	$(call tt_run,random-1,$(TT_SEED),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=1) $(call sim_plusarg,cycles=300000))

test-table-random-2: $(TT_BUILD)/tb.f
	$(call tt_run,random-2,$(shell expr $(TT_SEED) + 1),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=2) $(call sim_plusarg,cycles=300000))

test-table-random-3: $(TT_BUILD)/tb.f
	$(call tt_run,random-3,$(shell expr $(TT_SEED) + 2),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=3) $(call sim_plusarg,cycles=300000))

# every table test, the target the table's mutants run against
.PHONY: test-table
test-table: test-table-directed test-table-random-1 test-table-random-2 test-table-random-3
