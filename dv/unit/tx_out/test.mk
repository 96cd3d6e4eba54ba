# TX commit point and output stage unit tests
include dv/unit/unit.mk
TXOUT_DIR := dv/unit/tx_out
TXOUT_BUILD = $(BUILD)/tx_out
TXOUT_SOURCES := rtl/af_pkg.sv rtl/af_tx_commit.sv rtl/af_tx_lanes.sv $(TXOUT_DIR)/tb_tx_out.sv
TXOUT_SEED ?= 1

.PHONY: test-txout-directed test-txout-random-1 test-txout-random-2

$(TXOUT_BUILD)/tb.f: $(TXOUT_SOURCES)
	$(call unit_filelist,$(TXOUT_SOURCES))

# $(call txout_run,NAME,SEED,PLUSARGS)
txout_run = $(call unit_run,$(TXOUT_BUILD),tb_tx_out,$(1),$(2),af_tx_lanes,$(3),8)

test-txout-directed: $(TXOUT_BUILD)/tb.f
	$(call txout_run,directed,$(TXOUT_SEED),$(call sim_plusarg,test=directed))

test-txout-random-1: $(TXOUT_BUILD)/tb.f
	$(call txout_run,random-1,$(shell expr $(TXOUT_SEED) + 1),$(call sim_plusarg,test=random-1) $(call sim_plusarg,frames=2000))

test-txout-random-2: $(TXOUT_BUILD)/tb.f
	$(call txout_run,random-2,$(shell expr $(TXOUT_SEED) + 2),$(call sim_plusarg,test=random-2) $(call sim_plusarg,frames=2000))

# mode written with a frame in the output stage or its stream
.PHONY: test-txout-mode-change
test-txout-mode-change: $(TXOUT_BUILD)/tb.f
	$(call txout_run,mode-change,$(shell expr $(TXOUT_SEED) + 3),$(call sim_plusarg,test=mode-change))

# AM_INTERVAL written in 40GBASE-R with the datapath disabled, lowered and raised around the rounds
# already sent
.PHONY: test-txout-interval
test-txout-interval: $(TXOUT_BUILD)/tb.f
	$(call txout_run,interval,$(shell expr $(TXOUT_SEED) + 4),$(call sim_plusarg,test=interval))

# every TX output test
.PHONY: test-txout
test-txout: test-txout-directed test-txout-random-1 test-txout-random-2 test-txout-mode-change \
  test-txout-interval
