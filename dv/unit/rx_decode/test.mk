# Receive decode unit tests
include dv/unit/unit.mk
RXD_DIR := dv/unit/rx_decode
RXD_BUILD = $(BUILD)/rx_decode
RXD_SOURCES := rtl/af_pkg.sv rtl/af_rx_decode.sv $(RXD_DIR)/rxd_model_pkg.sv $(RXD_DIR)/tb_rx_decode.sv
RXD_SEED ?= 1

.PHONY: test-decode-directed test-decode-random-1 test-decode-random-2 test-decode-random-3

$(RXD_BUILD)/tb.f: $(RXD_SOURCES)
	$(call unit_filelist,$(RXD_SOURCES))

# $(call rxd_run,NAME,SEED,PLUSARGS)
rxd_run = $(call unit_run,$(RXD_BUILD),tb_rx_decode,$(1),$(2),af_rx_decode,$(3),3)

test-decode-directed: $(RXD_BUILD)/tb.f
	$(call rxd_run,directed,$(RXD_SEED),$(call sim_plusarg,test=directed))

# clean 40GBASE-R frames with gaps, each frame rebuilt from the beats
test-decode-random-1: $(RXD_BUILD)/tb.f
	$(call rxd_run,random-1,$(RXD_SEED),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=1) $(call sim_plusarg,cycles=1000000))

# 40GBASE-R with noise in both slots, link loss and disable
test-decode-random-2: $(RXD_BUILD)/tb.f
	$(call rxd_run,random-2,$(shell expr $(RXD_SEED) + 1),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=2) $(call sim_plusarg,cycles=1000000))

# short frames and heavy noise, switching between one and two blocks per beat at link loss
test-decode-random-3: $(RXD_BUILD)/tb.f
	$(call rxd_run,random-3,$(shell expr $(RXD_SEED) + 2),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=3) $(call sim_plusarg,cycles=1000000))

# every decode test, the target the decoder's mutants run against
.PHONY: test-decode
test-decode: test-decode-directed test-decode-random-1 test-decode-random-2 test-decode-random-3
