# TX framer unit tests
include dv/unit/unit.mk
TXFR_DIR := dv/unit/tx_framer
TXFR_BUILD = $(BUILD)/tx_framer
TXFR_SOURCES := rtl/af_pkg.sv rtl/macros/fakeram_256x128.sv rtl/macros/fakeregfile_128x64.sv \
  rtl/af_ram_sp.sv rtl/af_ram_1r1w.sv rtl/af_fifo.sv rtl/af_host_tx.sv rtl/af_tx_crc.sv \
  rtl/af_tx_patch.sv rtl/af_tx_stream.sv rtl/af_tx_tail.sv rtl/af_tx_udp_sum.sv \
  rtl/af_tx_line_read.sv rtl/af_tx_block_write.sv rtl/af_tx_framer.sv \
  $(TXFR_DIR)/tb_tx_framer.sv
TXFR_SEED ?= 1

.PHONY: test-txframer-late test-txframer-host test-txframer-host-extra

$(TXFR_BUILD)/tb.f: $(TXFR_SOURCES)
	$(call unit_filelist,$(TXFR_SOURCES))

# $(call txfr_run,TEST,TAIL)
txfr_run = $(call unit_run,$(TXFR_BUILD),tb_tx_framer,$(1),$(TXFR_SEED),af_tx_framer,$(call sim_plusarg,test=$(1)),$(2))

test-txframer-late: $(TXFR_BUILD)/tb.f
	$(call txfr_run,late,6)

# host frames dropped while the buffer is full, in 10GBASE-R
test-txframer-host: $(TXFR_BUILD)/tb.f
	$(call txfr_run,host,16)

# the host cases above, then a last beat that waits when HOST_TX_EN falls, random drops while lines
# are read, and a reset in the middle of a frame
test-txframer-host-extra: $(TXFR_BUILD)/tb.f
	$(call unit_run,$(TXFR_BUILD),tb_tx_framer,host-extra,$(TXFR_SEED),af_tx_framer,$(call sim_plusarg,test=host) $(call sim_plusarg,extra),20)
