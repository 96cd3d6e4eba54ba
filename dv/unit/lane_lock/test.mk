# Lane lock unit test
LL_DIR := dv/unit/lane_lock
LL_BUILD = $(BUILD)/lane_lock
LL_SOURCES := rtl/af_pkg.sv rtl/af_lane_lock.sv $(LL_DIR)/tb_lane_lock.sv
LL_SEED ?= 5

.PHONY: test-lanelock

$(LL_BUILD)/tb.f: $(LL_SOURCES)
	mkdir -p $(LL_BUILD)
	printf '%s\n' $(abspath $(LL_SOURCES)) > $@.$$$$ && mv -f $@.$$$$ $@

test-lanelock: $(LL_BUILD)/tb.f
	cd $(LL_BUILD) && $(call sim_run,tb_lane_lock,tb.f,$(LL_SEED),af_lane_lock,$(call sim_plusarg,cycles=400000)) \
	  > run.log 2>&1; status=$$?; tail -3 run.log; \
	  grep -q 'tb_lane_lock: PASS' run.log && [ $$status -eq 0 ]
