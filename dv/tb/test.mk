# Top-level testbench targets

TB_BUILD := $(BUILD)/tb
TB_LIB := $(TB_BUILD)/libaf_tb
TB_FILELIST ?= dv/tb/af_tb.f
TB_MODEL_LIB := $(if $(MODEL_LIB),$(MODEL_LIB),$(BUILD)/model/libafmodel.so)
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f) rtl/af_t2t_top.f

.PHONY: tb-lib

tb-lib: $(TB_LIB).so

$(TB_LIB).so: dv/tb/af_tb_dpi.c sw/af_t2t_regs.h
	mkdir -p $(TB_BUILD)
	$(CC) -O2 -Wall -shared -fPIC -Isw -o $@.$$$$ dv/tb/af_tb_dpi.c -lz && mv -f $@.$$$$ $@

# $(call tb_sim,RUN,TEST,MODE,SEED,EXTRA): one run against the port engine, log and capture in build/tb/RUN
tb_sim = mkdir -p $(TB_BUILD)/$(1) && rm -f $(TB_BUILD)/$(1)/tx.pcap && \
  { $(call sim_run,af_tb_top,$(TB_FILELIST),$(4),af_t2t_top,$(call sim_dpi,$(TB_LIB)) \
      $(call sim_dpi,$(basename $(TB_MODEL_LIB))) $(call sim_plusarg,TEST=$(2)) $(call sim_plusarg,MODE=$(3)) \
      $(call sim_plusarg,SEED=$(4)) $(call sim_plusarg,PCAP=$(TB_BUILD)/$(1)/tx.pcap) $(5)) \
      > $(TB_BUILD)/$(1)/sim.log 2>&1; status=$$?; grep '^tb:' $(TB_BUILD)/$(1)/sim.log; \
    if [ $$status -ne 0 ] || ! grep -q '^tb: PASS' $(TB_BUILD)/$(1)/sim.log; then \
      grep -m 40 -i 'error\|fatal' $(TB_BUILD)/$(1)/sim.log; echo "$(1): FAIL (log $(TB_BUILD)/$(1)/sim.log)"; exit 1; fi; }

# $(call tb_pcap,RUN,MIN_IPV4_FRAMES)
tb_pcap = bash dv/tb/check_pcap.sh $(TB_BUILD)/$(1)/tx.pcap $(2)

TB_DEPS := $(TB_LIB).so $(TB_MODEL_LIB) $(TB_SOURCES)

# $(call tb_test,RUN,TEST,MODE,SEED,EXTRA,MIN_IPV4_FRAMES): the rule of a test of one run, named
# test-top-RUN, with its capture checked by tb_pcap when MIN_IPV4_FRAMES is given
define tb_test
test-top-$(1): $$(TB_DEPS)
	$$(call tb_sim,$(1),$(2),$(3),$(4),$(5))
$(if $(6),	$$(call tb_pcap,$(1),$(6)))
endef

# Long frames with early and late triggers, enough in each mode for 50 orders started before their
# verdict and killed on a frame hit by noise
TB_NOISE := $(call sim_plusarg,WATCHDOG=6000000) $(call sim_plusarg,FRAMES=12000)
TB_NOISE_LONG_10G := $(call sim_plusarg,LONG_FRAMES=6000)
TB_NOISE_LONG_25G := $(call sim_plusarg,LONG_FRAMES=7000)
TB_NOISE_LONG_40G := $(call sim_plusarg,LONG_FRAMES=10000)
TB_STRESS := $(call sim_plusarg,WATCHDOG=2000000) $(call sim_plusarg,FRAMES=4000) $(call sim_plusarg,ERROR_RATE=1e-3)

# lane model and TX decoder against a loopback, and the capture check on good and bad checksums
test-top-selftest: $(TB_LIB).so
	mkdir -p $(TB_BUILD)/selftest
	$(call sim_run,af_tb_top,dv/tb/af_tb_selftest.f,1,af_t2t_top,$(call sim_define,AF_TB_NO_MODEL) \
	  $(call sim_dpi,$(TB_LIB)) $(call sim_plusarg,TEST=selftest) \
	  $(call sim_plusarg,PCAP=$(TB_BUILD)/selftest/tx.pcap)) > $(TB_BUILD)/selftest/sim.log 2>&1 || \
	  { cat $(TB_BUILD)/selftest/sim.log; exit 1; }
	grep -q '^tb: PASS' $(TB_BUILD)/selftest/sim.log
	bash dv/tb/check_pcap.sh $(TB_BUILD)/selftest/tx.pcap 16
	$(call sim_run,af_tb_top,dv/tb/af_tb_selftest.f,1,af_t2t_top,$(call sim_define,AF_TB_NO_MODEL) \
	  $(call sim_dpi,$(TB_LIB)) $(call sim_plusarg,TEST=selftest) $(call sim_plusarg,BADCSUM=1) \
	  $(call sim_plusarg,PCAP=$(TB_BUILD)/selftest/bad.pcap)) > $(TB_BUILD)/selftest/bad.log 2>&1
	if bash dv/tb/check_pcap.sh $(TB_BUILD)/selftest/bad.pcap 16 > $(TB_BUILD)/selftest/bad_check.log; then \
	  echo "check_pcap.sh passed a capture with bad UDP checksums"; exit 1; fi
	grep -q 'UDP checksum' $(TB_BUILD)/selftest/bad_check.log

# The 40GBASE-R lane models and TX receiver against the model, looped through the stand-in. It
# is listed with the model's tests, because the Verilator runs build the stand-in without the model.
test-top-selftest-40g: $(TB_LIB).so $(TB_MODEL_LIB)
	mkdir -p $(TB_BUILD)/selftest-40g
	$(call sim_run,af_tb_top,dv/tb/af_tb_selftest.f,3,af_t2t_top,$(call sim_dpi,$(TB_LIB)) \
	  $(call sim_dpi,$(basename $(TB_MODEL_LIB))) $(call sim_plusarg,TEST=selftest40) $(call sim_plusarg,MODE=2) \
	  $(call sim_plusarg,SEED=3) $(call sim_plusarg,LOOP40=1) \
	  $(call sim_plusarg,PCAP=$(TB_BUILD)/selftest-40g/tx.pcap)) > $(TB_BUILD)/selftest-40g/sim.log 2>&1 || \
	  { grep -m 40 -i 'error\|fatal\|^tb:' $(TB_BUILD)/selftest-40g/sim.log; exit 1; }
	grep '^tb:' $(TB_BUILD)/selftest-40g/sim.log
	grep -q '^tb: PASS' $(TB_BUILD)/selftest-40g/sim.log
	bash dv/tb/check_pcap.sh $(TB_BUILD)/selftest-40g/tx.pcap 16

# The monitor's checks for unknown outputs, on the RTL. The run that forces nothing must pass, and
# each run that forces x onto one port must fail with the check's message for that port. It is
# listed with the model's tests, because Verilator has no x to force.
TB_UNKNOWN_RUN := $(TB_BUILD)/selftest-unknown

# $(call tb_unknown,PORT,MESSAGE)
tb_unknown = mkdir -p $(TB_UNKNOWN_RUN)/$(1) && \
  if $(call sim_run,af_tb_top,$(TB_FILELIST),5,af_t2t_top,$(call sim_dpi,$(TB_LIB)) \
      $(call sim_dpi,$(basename $(TB_MODEL_LIB))) $(call sim_plusarg,TEST=selftest-unknown) \
      $(call sim_plusarg,MODE=0) $(call sim_plusarg,SEED=5) $(call sim_plusarg,FORCE_X=$(1))) \
      > $(TB_UNKNOWN_RUN)/$(1)/sim.log 2>&1; then \
    echo "selftest-unknown: passed with x on $(1)"; exit 1; fi && \
  grep -m 1 -F ': $(2)' $(TB_UNKNOWN_RUN)/$(1)/sim.log \
  || { echo "selftest-unknown: no check failed on $(1) (log $(TB_UNKNOWN_RUN)/$(1)/sim.log)"; exit 1; }

test-top-selftest-unknown: $(TB_DEPS)
	$(call tb_sim,selftest-unknown,selftest-unknown,0,5,)
	$(call tb_unknown,rx_slip,rx_slip unknown in reset)
	$(call tb_unknown,s_axis_tx_tready,s_axis_tx_tready unknown after reset)
	$(call tb_unknown,s_axil_rdata,s_axil_rdata unknown with s_axil_rvalid)
	$(call tb_unknown,tx_block,tx_block[0] unknown with tx_valid)

$(eval $(call tb_test,smoke-10g,smoke,0,11,,1))

$(eval $(call tb_test,smoke-25g,smoke,1,12,,1))

# 40GBASE-R: lanes swapped with up to 32 blocks of skew, markers every 256 blocks unless a test
# says otherwise
$(eval $(call tb_test,smoke-40g,smoke,2,13,,1))

$(eval $(call tb_test,kill-smoke-40g,kill-smoke,2,23,,1))

$(eval $(call tb_test,kill-40g,kill,2,24,,5))

# the marker interval, positions and bytes at their reset values
$(eval $(call tb_test,smoke-amreset-40g,smoke,2,14,$(call sim_plusarg,AM_INTERVAL=16383) $(call sim_plusarg,WATCHDOG=400000),1))

$(eval $(call tb_test,regs-40g,regs,2,124,,))

# Markers every 128 rounds, so that some triggers meet a TX marker round. The first run has one
# lane 32 blocks late. Its blocks then set the stamp of every block read out, so both slots of a
# beat always carry the same stamp. The second run keeps the lanes in step and gives them new
# phases every few orders, which gives the two slots of some beats different stamps. Both runs go
# ahead whatever the first one gives.
TB_LATENCY40 := $(call sim_plusarg,AM_INTERVAL=127)

test-top-latency-40g: $(TB_DEPS)
	result=0; \
	( $(call tb_sim,latency-40g,latency,2,7,$(TB_LATENCY40) $(call sim_plusarg,MAX_SKEW=1)) ) || result=1; \
	( $(call tb_sim,latency-step-40g,latency,2,17,$(TB_LATENCY40) $(call sim_plusarg,SKEW=0) $(call sim_plusarg,LANE_STAGGER)) ) || result=1; \
	exit $$result
	$(call tb_pcap,latency-40g,200)
	$(call tb_pcap,latency-step-40g,200)

# The same lanes and markers with a 256-byte template, so that every order starts at once.
test-top-latency-fast-40g: $(TB_DEPS)
	result=0; \
	( $(call tb_sim,latency-fast-40g,latency-fast,2,8,$(TB_LATENCY40) $(call sim_plusarg,MAX_SKEW=1)) ) || result=1; \
	( $(call tb_sim,latency-fast-step-40g,latency-fast,2,18,$(TB_LATENCY40) $(call sim_plusarg,SKEW=0) $(call sim_plusarg,LANE_STAGGER)) ) || result=1; \
	exit $$result
	$(call tb_pcap,latency-fast-40g,200)
	$(call tb_pcap,latency-fast-step-40g,200)

$(eval $(call tb_test,b2b-40g,b2b,2,53,,))

$(eval $(call tb_test,noise-40g,noise,2,67,$(TB_NOISE) $(TB_NOISE_LONG_40G),1000))

$(eval $(call tb_test,noise-stress-40g,noise,2,68,$(TB_STRESS),1000))

$(eval $(call tb_test,noise-margin0-40g,noise,2,69,$(TB_STRESS) $(call sim_plusarg,MARGIN=0),1000))

# BIP3 in byte 1 and marker bytes of our own
test-top-corner-40g: $(TB_DEPS)
	$(call tb_sim,corner-40g,corner,2,73,$(call sim_plusarg,WATCHDOG=600000) $(call sim_plusarg,AM_BIP_POS=1) \
	  $(call sim_plusarg,AM_CUSTOM=1))
	$(call tb_pcap,corner-40g,100)

# lanes without skew and in step, so that read-out pairs PCS lanes 0 and 1, then 2 and 3
$(eval $(call tb_test,boundary-40g,boundary,2,74,$(call sim_plusarg,SKEW=0) $(call sim_plusarg,WATCHDOG=400000),30))

$(eval $(call tb_test,los-40g,los,2,83,,1))

$(eval $(call tb_test,host-40g,host,2,93,$(call sim_plusarg,WATCHDOG=400000),20))

$(eval $(call tb_test,reset-40g,reset,2,103,,4))

$(eval $(call tb_test,hitless-40g,hitless,2,113,$(call sim_plusarg,WATCHDOG=400000),32))

$(eval $(call tb_test,random-40g,random,2,133,$(call sim_plusarg,WATCHDOG=4000000) $(call sim_plusarg,FRAMES=3000),250))

# starts in 10GBASE-R, changes to 40GBASE-R and back
$(eval $(call tb_test,modes-40g,modes,0,141,,5))

$(eval $(call tb_test,kill-10g,kill,0,21,,5))

$(eval $(call tb_test,kill-25g,kill,1,22,,5))

$(eval $(call tb_test,latency-10g,latency,0,31,,64))

$(eval $(call tb_test,latency-25g,latency,1,32,,64))

$(eval $(call tb_test,prefcs-10g,prefcs,0,41,$(call sim_plusarg,WATCHDOG=400000),40))

$(eval $(call tb_test,b2b-10g,b2b,0,51,,))

$(eval $(call tb_test,b2b-25g,b2b,1,52,,))

$(eval $(call tb_test,noise-10g,noise,0,61,$(TB_NOISE) $(TB_NOISE_LONG_10G),1000))

$(eval $(call tb_test,noise-25g,noise,1,62,$(TB_NOISE) $(TB_NOISE_LONG_25G),1000))

# ten times the target error rate, to hit more frames in the same time
$(eval $(call tb_test,noise-stress-10g,noise,0,63,$(TB_STRESS),1000))

$(eval $(call tb_test,noise-stress-25g,noise,1,64,$(TB_STRESS),1000))

# zero margin: good orders may be killed, bad ones must still never escape
$(eval $(call tb_test,noise-margin0-10g,noise,0,65,$(TB_STRESS) $(call sim_plusarg,MARGIN=0),1000))

$(eval $(call tb_test,noise-margin0-25g,noise,1,66,$(TB_STRESS) $(call sim_plusarg,MARGIN=0),1000))

$(eval $(call tb_test,regs-10g,regs,0,121,,))

# register writes with bits above the 12-bit length fields
$(eval $(call tb_test,regs-wide-10g,regs,0,122,$(call sim_plusarg,WIDE_WRITES=1),))

$(eval $(call tb_test,corner-10g,corner,0,71,$(call sim_plusarg,WATCHDOG=600000),100))

$(eval $(call tb_test,corner-25g,corner,1,72,$(call sim_plusarg,WATCHDOG=600000),100))

$(eval $(call tb_test,los-10g,los,0,81,,1))

$(eval $(call tb_test,host-10g,host,0,91,$(call sim_plusarg,WATCHDOG=400000),20))

# a cap written above the buffer, and host frames longer than the buffer
$(eval $(call tb_test,host-cap-10g,host-cap,0,94,,))

$(eval $(call tb_test,host-cap-40g,host-cap,2,95,,))

# Host frames dropped while the buffer is full or nearly full: over the cap, aborted or with a broken
# tkeep on the last or the first beat, and with HOST_TX_EN cleared while a frame waits for room
$(eval $(call tb_test,host-drop-cap-10g,host-drop-cap,0,96,,))

$(eval $(call tb_test,host-drop-last-10g,host-drop-last,0,97,,))

$(eval $(call tb_test,host-drop-enable-10g,host-drop-enable,0,98,,))

$(eval $(call tb_test,host-drop-first-10g,host-drop-first,0,99,,))

$(eval $(call tb_test,host-drop-cap-40g,host-drop-cap,2,196,,))

$(eval $(call tb_test,host-drop-last-40g,host-drop-last,2,197,,))

$(eval $(call tb_test,host-drop-enable-40g,host-drop-enable,2,198,,))

$(eval $(call tb_test,host-drop-first-40g,host-drop-first,2,199,,))

$(eval $(call tb_test,reset-10g,reset,0,101,,4))

$(eval $(call tb_test,hitless-10g,hitless,0,111,$(call sim_plusarg,WATCHDOG=400000),32))

$(eval $(call tb_test,random-10g,random,0,131,$(call sim_plusarg,WATCHDOG=6000000) $(call sim_plusarg,FRAMES=6000),500))

$(eval $(call tb_test,random-25g,random,1,132,$(call sim_plusarg,WATCHDOG=6000000) $(call sim_plusarg,FRAMES=6000),500))

$(eval $(call tb_test,regs-25g,regs,1,123,,))

$(eval $(call tb_test,los-25g,los,1,82,,1))

$(eval $(call tb_test,host-25g,host,1,92,$(call sim_plusarg,WATCHDOG=400000),20))

$(eval $(call tb_test,reset-25g,reset,1,102,,4))

$(eval $(call tb_test,hitless-25g,hitless,1,112,$(call sim_plusarg,WATCHDOG=400000),32))

# The same testbench in Verilator, for coverage runs: build/tb/verilator/Vaf_tb_top +TEST=... +MODE=...
# Add --coverage through TB_VERILATOR_FLAGS.
TB_VERILATOR_FLAGS ?=
TB_VL_BUILD := $(TB_BUILD)/verilator

.PHONY: tb-verilator

tb-verilator: $(TB_LIB).so $(TB_MODEL_LIB)
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style $(TB_VERILATOR_FLAGS) --top-module af_tb_top \
	  -f $(TB_FILELIST) --Mdir $(TB_VL_BUILD) -CFLAGS "-O0 -I$(abspath sw)" \
	  -LDFLAGS "-lz $(abspath $(TB_MODEL_LIB)) -Wl,-rpath,$(abspath $(dir $(TB_MODEL_LIB)))" \
	  $(abspath dv/tb/af_tb_dpi.c) -j 2 > $(TB_BUILD)/verilator.log 2>&1 || { tail -30 $(TB_BUILD)/verilator.log; exit 1; }

# Latency sweep, outside CI: both 40G latency tests, each with its two lane setups, over
# LATENCY_SWEEP_SEEDS. Every run goes ahead, and the target fails if any run fails. Give make -j
# to run them in parallel.
LATENCY_SWEEP_SEEDS ?= 201 202 203 204 205 206 207 208
latency_sweep_lanes = $(if $(filter step,$(1)),$(call sim_plusarg,SKEW=0) $(call sim_plusarg,LANE_STAGGER),$(call sim_plusarg,MAX_SKEW=1))
LATENCY_SWEEP_RUNS := $(foreach test,latency latency-fast,$(foreach lanes,skew step, \
  $(foreach seed,$(LATENCY_SWEEP_SEEDS),$(test)-$(lanes)-$(seed))))

define latency_sweep_rule
latency-sweep-run-$(1)-$(2)-$(3): $$(TB_DEPS)
	$$(call tb_sim,latency-sweep-40g/$(1)-$(2)-$(3),$(1),2,$(3),$$(TB_LATENCY40) $$(call latency_sweep_lanes,$(2)))
endef

$(foreach test,latency latency-fast,$(foreach lanes,skew step,$(foreach seed,$(LATENCY_SWEEP_SEEDS), \
  $(eval $(call latency_sweep_rule,$(test),$(lanes),$(seed))))))

.PHONY: latency-sweep-40g $(addprefix latency-sweep-run-,$(LATENCY_SWEEP_RUNS))

latency-sweep-40g: $(TB_DEPS)
	rm -rf $(TB_BUILD)/latency-sweep-40g
	result=0; $(MAKE) -k --no-print-directory $(addprefix latency-sweep-run-,$(LATENCY_SWEEP_RUNS)) > /dev/null 2>&1 \
	  || result=1; python3 dv/tb/latency_sweep.py $(TB_BUILD)/latency-sweep-40g $(LATENCY_SWEEP_RUNS) || result=1; \
	exit $$result

# The deskew at the marker interval bound, one lane 32 blocks behind the others, each lane in turn
# made the last to gain marker lock and new lane phases every round. AM_INTERVAL 72 is the smallest
# that AM_INTERVAL + 1 > 40 + 32 admits, and 68 is below it, where only the rounds that leave the
# latest lane last must give good orders.
$(eval $(call tb_test,skew-edge-40g,skew-edge,2,151,$(call sim_plusarg,AM_INTERVAL=72) $(call sim_plusarg,MAX_SKEW=1),25))

$(eval $(call tb_test,skew-below-40g,skew-edge,2,152,$(call sim_plusarg,AM_INTERVAL=68) $(call sim_plusarg,MAX_SKEW=1),6))

# AM_INTERVAL lowered below and above the rounds sent and raised while disabled, the far end
# following each write
$(eval $(call tb_test,am-interval-40g,am-interval,2,161,$(call sim_plusarg,AM_INTERVAL=1000) $(call sim_plusarg,WATCHDOG=400000),8))

# GROUP_PORT[0] ENABLE toggled once per feed frame while frames arrive back to back
$(eval $(call tb_test,group-race-10g,group-race,0,162,$(call sim_plusarg,WATCHDOG=1500000),8))

$(eval $(call tb_test,group-race-40g,group-race,2,163,$(call sim_plusarg,WATCHDOG=1500000),8))

# 64-byte datagrams with UDP lengths 0 to 7, each followed by a feed frame
$(eval $(call tb_test,udp-short-10g,udp-short,0,164,$(call sim_plusarg,WATCHDOG=600000),48))

$(eval $(call tb_test,udp-short-40g,udp-short,2,165,$(call sim_plusarg,WATCHDOG=600000),48))
