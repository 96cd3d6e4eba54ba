# Marker lock unit test
include dv/unit/unit.mk
AL_DIR := dv/unit/am_lock
AL_BUILD = $(BUILD)/am_lock
AL_SOURCES := rtl/af_pkg.sv rtl/af_am_lock.sv $(AL_DIR)/tb_am_lock.sv
AL_SEED ?= 3

.PHONY: test-amlock-directed test-amlock-interval

$(AL_BUILD)/tb.f: $(AL_SOURCES)
	$(call unit_filelist,$(AL_SOURCES))

test-amlock-directed: $(AL_BUILD)/tb.f
	$(call unit_run,$(AL_BUILD),tb_am_lock,run,$(AL_SEED),af_am_lock,,3)


# AM_INTERVAL written at both ends while the lane holds marker lock, lowered and raised around the
# blocks already sent
test-amlock-interval: $(AL_BUILD)/tb.f
	$(call unit_run,$(AL_BUILD),tb_am_lock,interval,$(AL_SEED),af_am_lock,$(call sim_plusarg,test=interval),12)
