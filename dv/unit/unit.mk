# Make functions of the unit benches, included by each unit's test.mk

# $(call unit_filelist,SOURCES): the recipe that writes a bench's file list. Parallel targets may
# need the same list, so each writes its own file and renames it into place.
unit_filelist = mkdir -p $(@D) && printf '%s\n' $(abspath $(1)) > $@.$$$$ && mv -f $@.$$$$ $@

# $(call unit_run,BUILD,BENCH,LOG,SEED,DUT_MODULE,PLUSARGS,TAIL): one run of BENCH in BUILD with
# its log in LOG.log, of which the last TAIL lines are shown. It passes when the simulator exits
# with zero and the log holds the bench's PASS line.
unit_run = cd $(1) && $(call sim_run,$(2),tb.f,$(4),$(5),$(6)) > $(3).log 2>&1; \
  status=$$?; tail -$(7) $(3).log; grep -q '$(2): PASS' $(3).log && [ $$status -eq 0 ]
