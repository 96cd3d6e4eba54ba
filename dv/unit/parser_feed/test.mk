# Frame parser and feed framer unit tests
include dv/unit/unit.mk
PF_DIR := dv/unit/parser_feed
PF_BUILD = $(BUILD)/parser
PF_SOURCES := rtl/af_pkg.sv rtl/af_feed_walk.sv rtl/af_hdr_capture.sv rtl/af_ipv4_csum.sv rtl/af_udp_walk.sv rtl/af_frame_parser.sv rtl/af_feed_framer.sv \
  $(PF_DIR)/af_pf_model_pkg.sv $(PF_DIR)/tb_parser_feed.sv
PF_SEED ?= 1

.PHONY: test-parser-directed test-parser-random-1 test-parser-random-2 test-parser-random-3 \
  test-parser-random-40g test-parser-directed-walk2 test-parser-random-walk2 test-parser-stream-10g \
  test-parser-boundary-40g test-parser-stream-40g test-parser-stream-40g-short \
  test-parser-group-toggle-10g test-parser-group-toggle-40g test-parser-udp-length \
  test-parser-udp-length-10g test-parser-udp-length-40g test-parser-group-toggle-stream

$(PF_BUILD)/tb.f: $(PF_SOURCES)
	$(call unit_filelist,$(PF_SOURCES))

# $(call pf_run,NAME,SEED,DUT_MODULE,PLUSARGS)
pf_run = $(call unit_run,$(PF_BUILD),tb_parser_feed,$(1),$(2),$(3),$(4),4)

test-parser-directed: $(PF_BUILD)/tb.f
	$(call pf_run,directed,$(PF_SEED),af_frame_parser,$(call sim_plusarg,test=directed))

test-parser-random-1: $(PF_BUILD)/tb.f
	$(call pf_run,random-1,$(PF_SEED),af_frame_parser,$(call sim_plusarg,test=random) $(call sim_plusarg,variant=1) $(call sim_plusarg,frames=400))

test-parser-random-2: $(PF_BUILD)/tb.f
	$(call pf_run,random-2,$(shell expr $(PF_SEED) + 1),af_feed_framer,$(call sim_plusarg,test=random) $(call sim_plusarg,variant=2) $(call sim_plusarg,frames=400))

test-parser-random-3: $(PF_BUILD)/tb.f
	$(call pf_run,random-3,$(shell expr $(PF_SEED) + 2),af_frame_parser,$(call sim_plusarg,test=random) $(call sim_plusarg,variant=0) $(call sim_plusarg,frames=400))

test-parser-random-40g: $(PF_BUILD)/tb.f
	$(call pf_run,random-40g,$(shell expr $(PF_SEED) + 3),af_feed_framer,$(call sim_plusarg,test=random) $(call sim_plusarg,variant=3) $(call sim_plusarg,frames=300) $(call sim_define,PF_BEAT16))

# 8-byte beats with the two-step walk that the top builds
test-parser-directed-walk2: $(PF_BUILD)/tb.f
	$(call pf_run,directed-walk2,$(PF_SEED),af_frame_parser,$(call sim_plusarg,test=directed) $(call sim_define,PF_WALK2))

test-parser-random-walk2: $(PF_BUILD)/tb.f
	$(call pf_run,random-walk2,$(shell expr $(PF_SEED) + 4),af_feed_framer,$(call sim_plusarg,test=random) $(call sim_plusarg,variant=0) $(call sim_plusarg,frames=400) $(call sim_define,PF_WALK2))

test-parser-stream-10g: $(PF_BUILD)/tb.f
	$(call pf_run,stream-10g,$(shell expr $(PF_SEED) + 5),af_frame_parser,$(call sim_plusarg,test=stream) $(call sim_plusarg,variant=0) $(call sim_plusarg,frames=400) $(call sim_define,PF_WALK2))

# 16-byte beats with two frame boundaries
test-parser-boundary-40g: $(PF_BUILD)/tb.f
	$(call pf_run,boundary-40g,$(PF_SEED),af_frame_parser,$(call sim_plusarg,test=boundary) $(call sim_plusarg,variant=0) $(call sim_define,PF_BEAT16))

test-parser-stream-40g: $(PF_BUILD)/tb.f
	$(call pf_run,stream-40g,$(shell expr $(PF_SEED) + 6),af_feed_framer,$(call sim_plusarg,test=stream) $(call sim_plusarg,variant=2) $(call sim_plusarg,frames=500) $(call sim_define,PF_BEAT16))

test-parser-stream-40g-short: $(PF_BUILD)/tb.f
	$(call pf_run,stream-40g-short,$(shell expr $(PF_SEED) + 7),af_frame_parser,$(call sim_plusarg,test=stream) $(call sim_plusarg,variant=1) $(call sim_plusarg,frames=500) $(call sim_define,PF_BEAT16))

# A group enabled and disabled under back-to-back feed frames, three seeds in each beat shape
pf_toggle_args = $(call sim_plusarg,test=group_toggle) $(call sim_plusarg,frames=150)

test-parser-group-toggle-10g: $(PF_BUILD)/tb.f
	$(call pf_run,group-toggle-10g-1,$(PF_SEED),af_frame_parser,$(pf_toggle_args) $(call sim_define,PF_WALK2))
	$(call pf_run,group-toggle-10g-2,$(shell expr $(PF_SEED) + 1),af_feed_framer,$(pf_toggle_args) $(call sim_define,PF_WALK2))
	$(call pf_run,group-toggle-10g-3,$(shell expr $(PF_SEED) + 2),af_frame_parser,$(pf_toggle_args) $(call sim_define,PF_WALK2))

test-parser-group-toggle-40g: $(PF_BUILD)/tb.f
	$(call pf_run,group-toggle-40g-1,$(PF_SEED),af_frame_parser,$(pf_toggle_args) $(call sim_define,PF_BEAT16))
	$(call pf_run,group-toggle-40g-2,$(shell expr $(PF_SEED) + 1),af_feed_framer,$(pf_toggle_args) $(call sim_define,PF_BEAT16))
	$(call pf_run,group-toggle-40g-3,$(shell expr $(PF_SEED) + 2),af_frame_parser,$(pf_toggle_args) $(call sim_define,PF_BEAT16))

# The group toggles under streams, where frames can end early and a close beat starts the next
pf_toggle_stream_args = $(pf_toggle_args) $(call sim_plusarg,stream)

test-parser-group-toggle-stream: $(PF_BUILD)/tb.f
	$(call pf_run,group-toggle-stream-10g,$(PF_SEED),af_feed_framer,$(pf_toggle_stream_args) $(call sim_define,PF_WALK2))
	$(call pf_run,group-toggle-stream-40g,$(shell expr $(PF_SEED) + 1),af_feed_framer,$(pf_toggle_stream_args) $(call sim_define,PF_BEAT16))

# UDP lengths of 0 to 17 and past the length range, each followed by feed frames
test-parser-udp-length: $(PF_BUILD)/tb.f
	$(call pf_run,udp-length,$(PF_SEED),af_frame_parser,$(call sim_plusarg,test=udp_length))

test-parser-udp-length-10g: $(PF_BUILD)/tb.f
	$(call pf_run,udp-length-10g,$(shell expr $(PF_SEED) + 1),af_frame_parser,$(call sim_plusarg,test=udp_length) $(call sim_define,PF_WALK2))

test-parser-udp-length-40g: $(PF_BUILD)/tb.f
	$(call pf_run,udp-length-40g,$(shell expr $(PF_SEED) + 2),af_feed_framer,$(call sim_plusarg,test=udp_length) $(call sim_define,PF_BEAT16))

# every parser and feed framer test, the target their mutants run against
.PHONY: test-parser
test-parser: $(shell awk '$$2 != "xfail" {print $$1}' dv/unit/parser_feed/tests.list)
