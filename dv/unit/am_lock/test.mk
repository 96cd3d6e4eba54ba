# Marker lock unit test
AL_DIR := dv/unit/am_lock
AL_BUILD = $(BUILD)/am_lock
AL_SOURCES := rtl/af_pkg.sv rtl/af_am_lock.sv $(AL_DIR)/tb_am_lock.sv
AL_SEED ?= 3

.PHONY: test-amlock-directed

$(AL_BUILD)/tb.f: $(AL_SOURCES)
	mkdir -p $(AL_BUILD)
	printf '%s\n' $(abspath $(AL_SOURCES)) > $@.$$$$ && mv -f $@.$$$$ $@

test-amlock-directed: $(AL_BUILD)/tb.f
	cd $(AL_BUILD) && $(call sim_run,tb_am_lock,tb.f,$(AL_SEED),af_am_lock,) > run.log 2>&1; \
	  status=$$?; tail -3 run.log; grep -q 'tb_am_lock: PASS' run.log && [ $$status -eq 0 ]

