# Verilator runs of the testbenches, and line and branch coverage of the RTL

VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3
COV_CC ?= gcc
COV_JOBS ?= 8
COV_BUILD ?= $(BUILD)/cov
COV_REPORT ?= $(BUILD)/coverage
COV_LARGE_SIZE ?= 3M
COV_LARGE_OPT ?= -O0

.PHONY: test-verilator-smoke test-verilator-table test-verilator-parser coverage cov-tools-check

# builds
COV_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -CFLAGS -O2 -j $(COV_JOBS) \
  -MAKEFLAGS "-f $(abspath dv/coverage/large_files.mk) COV_LARGE_SIZE=$(COV_LARGE_SIZE) COV_LARGE_OPT=$(COV_LARGE_OPT)"
COV_COVER_FLAGS := --coverage-line --coverage-user dv/coverage/verilator.vlt
COV_RTL := $(wildcard rtl/*.sv rtl/*.f rtl/macros/*.sv)
COV_DPI := $(COV_BUILD)/dpi/af_model.o $(COV_BUILD)/dpi/af_tb_dpi.o
COV_BUILD_DEPS := $(COV_DPI) $(COV_RTL) dv/coverage/verilator.vlt dv/coverage/large_files.mk

# cover points, bound into the port engine of the top-level coverage build
COV_POINTS_SV := dv/coverage/af_cover_points.sv dv/coverage/af_cover_bind.sv
COV_POINTS_LIST := dv/coverage/cover_points.tsv

# $(call cov_verilate,KIND,TOP,DIR,SOURCES): one testbench binary, with coverage for KIND cov
cov_verilate = rm -rf $(3) && mkdir -p $(3) && \
  $(VERILATOR) $(COV_VFLAGS) $(if $(filter cov,$(1)),$(COV_COVER_FLAGS)) --top-module $(2) -Mdir $(3) \
    $(4) $(abspath $(COV_DPI)) -LDFLAGS -lz > $(3)/build.log 2>&1 || \
  { grep -B2 -A6 '%Error' $(3)/build.log | head -60; echo "$(2): Verilator build failed (log $(3)build.log)"; exit 1; }

# a unit bench directory is the top module, then any defines after dashes (tb_parser_feed-PF_BEAT16)
cov_kind = $(firstword $(subst /, ,$(1)))
cov_defines = $(addprefix -D,$(wordlist 2,99,$(subst -, ,$(notdir $(1)))))

cov-tools-check:
	@for tool in $(VERILATOR) $(VERILATOR_COVERAGE) $(PYTHON) $(COV_CC); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

$(COV_BUILD)/dpi/af_model.o: dv/model/af_model.c dv/model/af_model.h sw/af_t2t_regs.h
	mkdir -p $(dir $@)
	$(COV_CC) -std=c11 -O2 -Wall -Wextra -c -o $@ dv/model/af_model.c

$(COV_BUILD)/dpi/af_tb_dpi.o: dv/tb/af_tb_dpi.c sw/af_t2t_regs.h
	mkdir -p $(dir $@)
	$(COV_CC) -O2 -Wall -Isw -c -o $@ dv/tb/af_tb_dpi.c

$(COV_BUILD)/%/af_tb_top/Vaf_tb_top: $(COV_BUILD_DEPS) $(COV_POINTS_SV) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
	$(call cov_verilate,$*,af_tb_top,$(dir $@),-f dv/tb/af_tb.f $(if $(filter cov,$*),$(COV_POINTS_SV)))

# The selftest swaps the port engine for a loopback and runs without the model.
$(COV_BUILD)/%/selftest/Vaf_tb_top: $(COV_BUILD_DEPS) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
	$(call cov_verilate,$*,af_tb_top,$(dir $@),-DAF_TB_NO_MODEL -f dv/tb/af_tb_selftest.f)

# The unit source lists are read in the recipe, because their fragments are included after this one.
$(COV_BUILD)/%/Vtb_trigger_table: $(COV_BUILD_DEPS) $(wildcard dv/unit/trigger_table/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_trigger_table,$(dir $@),$(call cov_defines,$*) $(TT_SOURCES))

$(COV_BUILD)/%/Vtb_parser_feed: $(COV_BUILD_DEPS) $(wildcard dv/unit/parser_feed/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_parser_feed,$(dir $@),$(call cov_defines,$*) $(PF_SOURCES))

$(COV_BUILD)/%/Vtb_lane_lock: $(COV_BUILD_DEPS) $(wildcard dv/unit/lane_lock/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_lane_lock,$(dir $@),$(call cov_defines,$*) $(LL_SOURCES))

$(COV_BUILD)/%/Vtb_rx_decode: $(COV_BUILD_DEPS) $(wildcard dv/unit/rx_decode/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_rx_decode,$(dir $@),$(call cov_defines,$*) $(RXD_SOURCES))

$(COV_BUILD)/%/Vtb_rx_check: $(COV_BUILD_DEPS) $(wildcard dv/unit/rx_check/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_rx_check,$(dir $@),$(call cov_defines,$*) $(RC_SOURCES))

$(COV_BUILD)/%/Vtb_tx_out: $(COV_BUILD_DEPS) $(wildcard dv/unit/tx_out/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_tx_out,$(dir $@),$(call cov_defines,$*) $(TXOUT_SOURCES))

$(COV_BUILD)/%/Vtb_deskew: $(COV_BUILD_DEPS) $(wildcard dv/unit/deskew/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_deskew,$(dir $@),$(call cov_defines,$*) $(DK_SOURCES))

$(COV_BUILD)/%/Vtb_am_lock: $(COV_BUILD_DEPS) $(wildcard dv/unit/am_lock/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_am_lock,$(dir $@),$(call cov_defines,$*) $(AL_SOURCES))

$(COV_BUILD)/%/Vtb_tx_framer: $(COV_BUILD_DEPS) $(wildcard dv/unit/tx_framer/*.sv)
	$(call cov_verilate,$(call cov_kind,$*),tb_tx_framer,$(dir $@),$(call cov_defines,$*) $(TXFR_SOURCES))

# runs
cov_runs = COV_BUILD=$(COV_BUILD) COV_JOBS=$(COV_JOBS) MAKE="$(MAKE)" bash dv/coverage/run.sh

test-verilator-smoke: cov-tools-check
	$(cov_runs) plain test-top-smoke-10g test-top-smoke-25g

test-verilator-table: cov-tools-check
	$(cov_runs) plain $$(sed 's/#.*//' dv/unit/trigger_table/tests.list | awk '$$2 != "xfail" {print $$1}')

test-verilator-parser: cov-tools-check
	$(cov_runs) plain $$(sed 's/#.*//' dv/unit/parser_feed/tests.list | awk '$$2 != "xfail" {print $$1}')

# any single test target under Verilator, such as verilator-test-top-kill-10g
verilator-%: cov-tools-check
	$(cov_runs) plain $*

coverage: cov-tools-check
	rm -rf $(COV_BUILD)/cov/data $(COV_BUILD)/cov/runs $(COV_REPORT)
	mkdir -p $(COV_BUILD)/cov/data $(COV_REPORT)
	$(cov_runs) cov; status=$$?; \
	  ls $(COV_BUILD)/cov/data/*.dat >/dev/null 2>&1 || { echo "coverage: no coverage data written"; exit 1; }; \
	  $(VERILATOR_COVERAGE) --write $(COV_REPORT)/merged.dat $(COV_BUILD)/cov/data/*.dat && \
	  $(VERILATOR_COVERAGE) --write-info $(COV_REPORT)/merged.info $(COV_REPORT)/merged.dat && \
	  $(VERILATOR_COVERAGE) --annotate $(COV_REPORT)/annotated --annotate-min 1 $(COV_REPORT)/merged.dat && \
	  $(PYTHON) dv/coverage/summary.py $(COV_REPORT)/merged.dat dv/coverage/exclusions.tsv \
	    $(COV_POINTS_LIST) $(TOP_F) $(COV_REPORT)/summary.txt || exit 1; \
	  if [ $$status -ne 0 ]; then echo "coverage: tests failed under Verilator, see above"; exit 1; fi

# Inside a Verilator run, the simulator commands of the test fragments start a Verilator binary.
# Defines pick the binary, since they are fixed when it is built. The coverage file is named after
# the target, seed and plusargs, because one target may run twice.
ifneq ($(COV_KIND),)
sim_define = cov-define:$(1)
cov_run_defines = $(patsubst cov-define:%,%,$(filter cov-define:%,$(1)))
cov_bench = $(if $(filter AF_TB_NO_MODEL,$(2)),selftest,$(1)$(addprefix -,$(2)))
cov_binary = $(abspath $(COV_BUILD)/$(COV_KIND)/$(call cov_bench,$(1),$(call cov_run_defines,$(2)))/V$(1))
sim_run = $(call cov_binary,$(1),$(5)) +verilator+seed+$(3) +verilator+rand+reset+2 \
  $(if $(filter cov,$(COV_KIND)),+verilator+coverage+file+$(abspath $(COV_BUILD)/cov/data)/$@-$(3)-$$(printf '%s' '$(strip $(5))' | cksum | cut -d' ' -f1).dat) \
  $(filter-out cov-define:%,$(5))
sim_run_x = $(call sim_run,$(1),$(2),$(3),,$(4))
sim_dpi =
endif
