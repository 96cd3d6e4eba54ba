# RX check unit tests: FCS check, verdict and RX copy together
include dv/unit/unit.mk
RC_DIR := dv/unit/rx_check
RC_BUILD = $(BUILD)/rx_check
RC_SOURCES := rtl/af_pkg.sv rtl/macros/fakeregfile_128x64.sv rtl/af_ram_1r1w.sv rtl/af_fifo.sv \
  rtl/af_fcs_check.sv rtl/af_verdict.sv rtl/af_rx_copy.sv $(RC_DIR)/rc_model_pkg.sv \
  $(RC_DIR)/tb_rx_check.sv
RC_SEED ?= 1

.PHONY: test-rxcheck-directed test-rxcheck-random-1 test-rxcheck-random-2 test-rxcheck-random-3

$(RC_BUILD)/tb.f: $(RC_SOURCES)
	$(call unit_filelist,$(RC_SOURCES))

# $(call rc_run,NAME,SEED,PLUSARGS)
rc_run = $(call unit_run,$(RC_BUILD),tb_rx_check,$(1),$(2),af_rx_copy,$(3),5)

test-rxcheck-directed: $(RC_BUILD)/tb.f
	$(call rc_run,directed,$(RC_SEED),$(call sim_plusarg,test=directed))

# 16-byte beats, every beat kind, switching to 8-byte beats every 200 frames
test-rxcheck-random-1: $(RC_BUILD)/tb.f
	$(call rc_run,random-1,$(RC_SEED),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=1) $(call sim_plusarg,frames=1500))

# 16-byte beats, mostly short frames closed by the next start and bursts of 64-byte frames
test-rxcheck-random-2: $(RC_BUILD)/tb.f
	$(call rc_run,random-2,$(shell expr $(RC_SEED) + 1),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=2) $(call sim_plusarg,frames=3000))

# 8-byte beats as in 10GBASE-R, a slow host and frames past the copy's MAX_FRAME
test-rxcheck-random-3: $(RC_BUILD)/tb.f
	$(call rc_run,random-3,$(shell expr $(RC_SEED) + 2),$(call sim_plusarg,test=random) $(call sim_plusarg,variant=3) $(call sim_plusarg,frames=1500))

# every RX check test
.PHONY: test-rxcheck
test-rxcheck: $(shell awk '$$2 != "xfail" {print $$1}' dv/unit/rx_check/tests.list)
