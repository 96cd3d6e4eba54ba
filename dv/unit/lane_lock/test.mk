# Lane lock unit test
include dv/unit/unit.mk
LL_DIR := dv/unit/lane_lock
LL_BUILD = $(BUILD)/lane_lock
LL_SOURCES := rtl/af_pkg.sv rtl/af_lane_lock.sv $(LL_DIR)/tb_lane_lock.sv
LL_SEED ?= 5

.PHONY: test-lanelock

$(LL_BUILD)/tb.f: $(LL_SOURCES)
	$(call unit_filelist,$(LL_SOURCES))

test-lanelock: $(LL_BUILD)/tb.f
	$(call unit_run,$(LL_BUILD),tb_lane_lock,run,$(LL_SEED),af_lane_lock,$(call sim_plusarg,cycles=400000),3)
