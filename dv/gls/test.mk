# Gate-level simulation of a netlist under the top-level testbench

GLS_BUILD := $(BUILD)/gls
ROUTED_NETLIST ?= $(BUILD)/pnr/results/asap7/$(TOP)/base/6_final.v
NETLIST ?= $(ROUTED_NETLIST)
GLS_FILELIST := $(GLS_BUILD)/gls.f
GLS_CELL_DIR = $(ASAP7_PLATFORM)/verilog/stdcell
GLS_MACRO_MODELS := $(sort $(wildcard rtl/macros/*.sv))
GLS_TESTS := smoke-10g smoke-25g smoke-40g kill-smoke-40g

.PHONY: gls gls-synth gls-filelist $(addprefix gls-,$(GLS_TESTS))

# The testbench's own file list with the netlist, the RVT cell models and the macro models in
# place of the RTL. The tap, fill and decap cells of a routed netlist have empty models.
gls-filelist:
	@test -s "$(NETLIST)" || { echo "gls: no netlist at $(NETLIST) (run the layout, or give NETLIST=)"; exit 1; }
	@test -n "$(wildcard $(GLS_CELL_DIR)/*RVT*.v)" && test -s "$(GLS_CELL_DIR)/empty.v" \
		|| { echo "gls: no cell models in $(GLS_CELL_DIR): set FLOW_HOME or ASAP7_PLATFORM"; exit 1; }
	@grep -q '^-f rtl/af_t2t_top.f$$' $(TB_FILELIST) \
		|| { echo "gls: $(TB_FILELIST) does not read the RTL through rtl/af_t2t_top.f"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	@{ printf '%s\n' $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v \
		$(abspath $(GLS_MACRO_MODELS)) $(abspath $(NETLIST)); \
	  grep -v '^-f rtl/af_t2t_top.f$$' $(TB_FILELIST); } > $(GLS_FILELIST)

# $(call gls_sim,RUN,TEST,MODE,SEED,MIN_IPV4_FRAMES): one smoke run of the netlist from X, as
# its RTL target in the testbench runs it, with its log, capture and wall time in build/gls/RUN
gls_sim = mkdir -p $(GLS_BUILD)/$(1) && rm -f $(GLS_BUILD)/$(1)/tx.pcap $(GLS_BUILD)/$(1)/wall_s && \
  start=$$(date +%s) && \
  { $(call gls_run,af_tb_top,$(GLS_FILELIST),$(4),$(call sim_dpi,$(TB_LIB)) \
      $(call sim_dpi,$(basename $(TB_MODEL_LIB))) $(call sim_plusarg,TEST=$(2)) $(call sim_plusarg,MODE=$(3)) \
      $(call sim_plusarg,SEED=$(4)) $(call sim_plusarg,PCAP=$(GLS_BUILD)/$(1)/tx.pcap)) \
      > $(GLS_BUILD)/$(1)/sim.log 2>&1; status=$$?; \
    echo $$(( $$(date +%s) - start )) > $(GLS_BUILD)/$(1)/wall_s; grep '^tb:' $(GLS_BUILD)/$(1)/sim.log; \
    if [ $$status -ne 0 ] || ! grep -q '^tb: PASS' $(GLS_BUILD)/$(1)/sim.log; then \
      grep -m 40 -i 'error\|fatal' $(GLS_BUILD)/$(1)/sim.log; \
      echo "gls-$(1): FAIL (log $(GLS_BUILD)/$(1)/sim.log)"; exit 1; fi; } && \
  bash dv/tb/check_pcap.sh $(GLS_BUILD)/$(1)/tx.pcap $(5) && \
  echo "gls-$(1): PASS in $$(cat $(GLS_BUILD)/$(1)/wall_s) s"

# the testbench and model libraries come from their own fragments, which are read after this one
GLS_DEPS := gls-filelist tb-lib model

# the seeds and plusargs of test-top-smoke-10g, -25g, -40g and test-top-kill-smoke-40g
gls-smoke-10g: $(GLS_DEPS)
	@$(call gls_sim,smoke-10g,smoke,0,11,1)

gls-smoke-25g: $(GLS_DEPS)
	@$(call gls_sim,smoke-25g,smoke,1,12,1)

gls-smoke-40g: $(GLS_DEPS)
	@$(call gls_sim,smoke-40g,smoke,2,13,1)

gls-kill-smoke-40g: $(GLS_DEPS)
	@$(call gls_sim,kill-smoke-40g,kill-smoke,2,23,1)

# every run, then the table; a failed run is listed and fails the target at the end
gls:
	@$(MAKE) --no-print-directory gls-filelist NETLIST="$(NETLIST)"
	@rm -f $(foreach test,$(GLS_TESTS),$(GLS_BUILD)/$(test)/wall_s)
	@failed=; for test in $(GLS_TESTS); do \
		$(MAKE) --no-print-directory gls-$$test NETLIST="$(NETLIST)" || failed="$$failed $$test"; \
	done; \
	echo "netlist $(NETLIST)"; \
	for test in $(GLS_TESTS); do \
		printf '%-16s %s s\n' $$test "$$(cat $(GLS_BUILD)/$$test/wall_s 2>/dev/null || echo none)"; \
	done; \
	test -z "$$failed" || { echo "gls failed for:$$failed"; exit 1; }

# the same runs on the netlist of make synth
gls-synth:
	@$(MAKE) --no-print-directory gls NETLIST=$(SYNTH_BUILD)/$(TOP)/$(TOP).v
