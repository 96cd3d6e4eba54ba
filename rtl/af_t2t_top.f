rtl/af_pkg.sv
rtl/af_regs_pkg.sv
rtl/af_reset_sync.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeregfile_128x64.sv
rtl/af_ram_sp.sv
rtl/af_ram_1r1w.sv
rtl/af_fifo.sv
rtl/af_counters.sv
rtl/af_regs_tmpl.sv
rtl/af_regs.sv
rtl/af_lane_lock.sv
rtl/af_am_lock.sv
rtl/af_deskew.sv
rtl/af_rx_decode.sv
rtl/af_feed_walk.sv
rtl/af_hdr_capture.sv
rtl/af_ipv4_csum.sv
rtl/af_udp_walk.sv
rtl/af_frame_parser.sv
rtl/af_fcs_check.sv
rtl/af_verdict.sv
rtl/af_feed_framer.sv
rtl/af_trigger_table.sv
rtl/af_order_queue.sv
rtl/af_host_tx.sv
rtl/af_tx_crc.sv
rtl/af_tx_patch.sv
rtl/af_tx_stream.sv
rtl/af_tx_tail.sv
rtl/af_tx_udp_sum.sv
rtl/af_tx_line_read.sv
rtl/af_tx_block_write.sv
rtl/af_tx_framer.sv
rtl/af_tx_commit.sv
rtl/af_tx_lanes.sv
rtl/af_rx_copy.sv
rtl/af_t2t_top.sv
