# Kill invariant and deskew proofs, and the same properties in simulation

FORMAL_DIR := dv/formal
FORMAL_BUILD = $(abspath $(BUILD))/formal
SBY ?= sby
FORMAL_TOOLS := $(SBY) yosys yosys-abc yices-smt2
FORMAL_SEED ?= 1
FORMAL_SIM_CYCLES ?= 200000
FORMAL_SIM_SOURCES := rtl/af_pkg.sv rtl/af_order_queue.sv rtl/af_tx_commit.sv \
  $(FORMAL_DIR)/af_kill_formal.sv $(FORMAL_DIR)/af_kill_formal_tb.sv

FORMAL_TARGETS := formal-commit formal-origin formal-queue formal-sent formal-cover formal-sim \
  formal-sim-enable formal-deskew formal-deskew-sim

# Expected failures, each with its reason (none at present)
FORMAL_XFAIL :=

.PHONY: formal $(FORMAL_TARGETS)

# every target runs, and any unexpected failure fails the whole
formal:
	@mkdir -p $(FORMAL_BUILD)
	@fail=0; for target in $(FORMAL_TARGETS); do \
	  if $(MAKE) --no-print-directory -s $$target > $(FORMAL_BUILD)/$$target.out 2>&1; \
	  then result=pass; else result=fail; fi; \
	  case " $(FORMAL_XFAIL) " in *" $$target "*) \
	    if [ $$result = fail ]; then result=xfail; else result=xpass; fi ;; esac; \
	  case $$result in \
	    pass) echo "PASS  $$target" ;; \
	    xfail) echo "XFAIL $$target (known issue)" ;; \
	    xpass) echo "XPASS $$target (listed as a known issue but passed)" ;; \
	    *) echo "FAIL  $$target"; tail -n 20 $(FORMAL_BUILD)/$$target.out; fail=1 ;; \
	  esac; \
	done; exit $$fail

# $(call formal_prove,TASK): only a PASS status passes, so a counterexample, an undecided proof or a
# tool error fails
formal_prove = for tool in $(FORMAL_TOOLS); do \
    command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done; \
  mkdir -p $(FORMAL_BUILD); rm -f $(FORMAL_BUILD)/$(1)/status; \
  cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/$(1) af_kill.sby $(1) \
    > $(FORMAL_BUILD)/$(1).log 2>&1; \
  status=$$(awk '{print $$1; exit}' $(FORMAL_BUILD)/$(1)/status 2>/dev/null); \
  grep -E 'summary: (Elapsed clock|.*failed|.*reached|.*unreached)' $(FORMAL_BUILD)/$(1).log; \
  echo "formal $(1): $${status:-ERROR}"; [ "$$status" = PASS ]

formal-commit:
	@$(call formal_prove,commit)

formal-origin:
	@$(call formal_prove,origin)

formal-queue:
	@$(call formal_prove,queue)

formal-sent:
	@$(call formal_prove,sent)

formal-cover:
	@$(call formal_prove,cover)

$(FORMAL_BUILD)/sim.f: $(FORMAL_SIM_SOURCES)
	mkdir -p $(FORMAL_BUILD)
	printf '%s\n' $(abspath $(FORMAL_SIM_SOURCES)) > $@

# $(call formal_sim,RUN,EXTRA)
formal_sim = cd $(FORMAL_BUILD) && \
  $(call sim_run,af_kill_formal_tb,sim.f,$(FORMAL_SEED),af_kill_formal, \
    $(call sim_plusarg,cycles=$(FORMAL_SIM_CYCLES)) $(2)) > $(1).log 2>&1; status=$$?; \
  grep '^af_kill_formal_tb:' $(1).log; \
  if [ $$status -ne 0 ] || ! grep -q '^af_kill_formal_tb: PASS' $(1).log; then \
    grep -m 20 -i 'error\|fatal' $(1).log; \
    echo "$(1): FAIL (log $(FORMAL_BUILD)/$(1).log)"; exit 1; fi

formal-sim: $(FORMAL_BUILD)/sim.f
	@$(call formal_sim,sim,$(call sim_plusarg,no_enable_dip))

formal-sim-enable: $(FORMAL_BUILD)/sim.f
	@$(call formal_sim,sim-enable,)

# Deskew proofs: order covers loss, duplication, order and payload, time covers the read-out rule,
# and cover shows that the lane assumptions still reach alignment, read-out past a marker round and
# realignment
DESKEW_SIM_SOURCES := rtl/af_pkg.sv rtl/macros/fakeregfile_128x64.sv rtl/af_ram_1r1w.sv \
  rtl/af_fifo.sv rtl/af_deskew.sv $(FORMAL_DIR)/af_deskew_formal_ports.sv \
  $(FORMAL_DIR)/af_deskew_formal.sv $(FORMAL_DIR)/af_deskew_formal_tb.sv
DESKEW_TASKS := order time order_3 time_3 cover cover_3
DESKEW_TOOLS := $(FORMAL_TOOLS) bitwuzla

.PHONY: formal-deskew formal-deskew-sim

# The tasks run side by side. Each passes only when SymbiYosys reports PASS, so a counterexample, a
# failed induction step, an unreached cover, a time-out or a tool error fails the target.
formal-deskew:
	@for tool in $(DESKEW_TOOLS); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done; \
	mkdir -p $(FORMAL_BUILD); \
	for task in $(DESKEW_TASKS); do \
	  rm -f $(FORMAL_BUILD)/deskew-$$task/status; \
	  (cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/deskew-$$task af_deskew.sby $$task \
	    > $(FORMAL_BUILD)/deskew-$$task.log 2>&1) & \
	done; wait; \
	fail=0; for task in $(DESKEW_TASKS); do \
	  status=$$(awk '{print $$1; exit}' $(FORMAL_BUILD)/deskew-$$task/status 2>/dev/null); \
	  grep -E 'summary: (Elapsed clock|.*failed|.*reached|.*unreached|counterexample|successful)' \
	    $(FORMAL_BUILD)/deskew-$$task.log; \
	  echo "formal deskew $$task: $${status:-ERROR}"; [ "$$status" = PASS ] || fail=1; \
	done; exit $$fail

$(FORMAL_BUILD)/deskew-sim.f: $(DESKEW_SIM_SOURCES)
	mkdir -p $(FORMAL_BUILD)
	printf '%s\n' $(abspath $(DESKEW_SIM_SOURCES)) > $@

# $(call deskew_sim,RUN,EXTRA)
deskew_sim = cd $(FORMAL_BUILD) && \
  $(call sim_run,af_deskew_formal_tb,deskew-sim.f,$(FORMAL_SEED),af_deskew, \
    $(call sim_plusarg,cycles=$(FORMAL_SIM_CYCLES)) $(2)) > $(1).log 2>&1; status=$$?; \
  grep '^af_deskew_formal_tb:' $(1).log; \
  if [ $$status -ne 0 ] || ! grep -q '^af_deskew_formal_tb: PASS' $(1).log; then \
    grep -m 20 -i 'error\|fatal' $(1).log; \
    echo "$(1): FAIL (log $(FORMAL_BUILD)/$(1).log)"; exit 1; fi

# the proofs' two sizes, then the real FIFO depth and skew
formal-deskew-sim: $(FORMAL_BUILD)/deskew-sim.f
	@fail=0; \
	( $(call deskew_sim,deskew-sim,) ) || fail=1; \
	( $(call deskew_sim,deskew-sim-3,$(call sim_define,DESKEW_DEPTH_3)) ) || fail=1; \
	( $(call deskew_sim,deskew-sim-full,$(call sim_define,DESKEW_FULL_SIZE)) ) || fail=1; \
	exit $$fail
