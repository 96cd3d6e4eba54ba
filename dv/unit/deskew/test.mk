# Marker lock and deskew unit tests
include dv/unit/unit.mk
DK_DIR := dv/unit/deskew
DK_BUILD = $(BUILD)/deskew
DK_RTL ?= rtl/af_ram_1r1w.sv rtl/af_fifo.sv rtl/af_am_lock.sv rtl/af_deskew.sv
DK_SOURCES = rtl/af_pkg.sv rtl/macros/fakeregfile_128x64.sv $(DK_RTL) \
  $(DK_DIR)/deskew_lane_model.sv $(DK_DIR)/tb_deskew.sv
DK_SEED ?= 1

.PHONY: test-deskew test-deskew-directed test-deskew-random-1 test-deskew-random-2 \
  test-deskew-random-3

# rewritten on every run, so that a change of DK_RTL takes effect
.PHONY: $(DK_BUILD)/tb.f
$(DK_BUILD)/tb.f: $(DK_SOURCES)
	$(call unit_filelist,$(DK_SOURCES))

# $(call dk_run,NAME,SEED,DUT_MODULE,PLUSARGS)
dk_run = $(call unit_run,$(DK_BUILD),tb_deskew,$(1),$(2),$(3),$(4),4)

test-deskew-directed: $(DK_BUILD)/tb.f
	$(call dk_run,directed,$(DK_SEED),af_deskew,$(call sim_plusarg,test=directed) $(call sim_plusarg,interval=127))

# every permutation at AM_INTERVAL 63 with the skew that interval allows, then at 127 with 32
# blocks of skew from another start
test-deskew-random-1: $(DK_BUILD)/tb.f
	$(call dk_run,random-1,$(DK_SEED),af_deskew,$(call sim_plusarg,test=random) $(call sim_plusarg,variant=1) \
	  $(call sim_plusarg,interval=63) $(call sim_plusarg,skew_limit=23) $(call sim_plusarg,epochs=24) \
	  $(call sim_plusarg,epoch_cycles=4000))

test-deskew-random-2: $(DK_BUILD)/tb.f
	$(call dk_run,random-2,$(shell expr $(DK_SEED) + 1),af_am_lock,$(call sim_plusarg,test=random) \
	  $(call sim_plusarg,variant=2) $(call sim_plusarg,interval=127) $(call sim_plusarg,epochs=24) \
	  $(call sim_plusarg,permutation=12) $(call sim_plusarg,epoch_cycles=4000))

# the reset AM_INTERVAL of 16383
test-deskew-random-3: $(DK_BUILD)/tb.f
	$(call dk_run,random-3,$(shell expr $(DK_SEED) + 2),af_deskew,$(call sim_plusarg,test=random) \
	  $(call sim_plusarg,variant=3) $(call sim_plusarg,interval=16383) $(call sim_plusarg,epochs=3) \
	  $(call sim_plusarg,permutation=5))

# every deskew test, the target the deskew's mutants run against
test-deskew: test-deskew-directed test-deskew-random-1 test-deskew-random-2 test-deskew-random-3
