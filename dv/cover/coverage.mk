# Coverage builds and runs in Verilator

SHELL := /bin/bash

BUILD_DIR   ?= build
COVER_OUT   := $(BUILD_DIR)/coverage
COVER_LISTS ?= dv/unit/units.list dv/tests/tests.list
COVER_GOAL  ?= 90

# -O1 costs the least processor time over a run. -O0 runs the top-level tests about seven times
# slower, and -Os adds a third to a top-level build, which its faster tests do not win back.
COVER_OPT ?= -O1

VERILATOR_COVER := --cc --exe --main --timing --assert --coverage-line --coverage-user \
                   -Wno-fatal -Wno-lint -Wno-style -Wno-FUNCTIMECTL -Wno-IMPURE

.SECONDEXPANSION:
.PHONY: report FORCE
.DEFAULT_GOAL := report

include $(COVER_OUT)/plan.mk

# Keep only the builds that COVER_BUILDS names and the tests that COVER_TESTS names, and leave
# out the tests that COVER_SKIP names, each with % as a wildcard
ifneq ($(COVER_TESTS),)
TESTS := $(filter $(COVER_TESTS),$(TESTS))
BUILDS := $(filter $(sort $(foreach test,$(TESTS),$($(test).build))),$(BUILDS))
endif
ifneq ($(COVER_BUILDS),)
BUILDS := $(filter $(COVER_BUILDS),$(BUILDS))
TESTS := $(foreach test,$(TESTS),$(if $(filter $(BUILDS),$($(test).build)),$(test)))
endif
TESTS := $(filter-out $(COVER_SKIP),$(TESTS))

# Write the plan on every run, since COVER_LISTS may name other lists, but replace it only when
# it changes, because every test depends on it
$(COVER_OUT)/plan.mk: FORCE
	@mkdir -p $(@D)
	@bash dv/cover/plan.sh $(COVER_LISTS) >$@.new && { cmp -s $@.new $@ || mv $@.new $@; }

# Build each configuration once. Verilator leaves its output alone when no input changed, so a
# rerun recompiles only what changed, and the C++ compile shares the jobs of this make.
# FUNCTIMECTL is waived because the unit testbenches call a fail task, which holds no timing
# control, from functions. IMPURE is waived because the far unit testbench's tasks with ref
# arguments write module variables.
# Every build compiles the same Verilator runtime with the same options, so the first build to
# finish keeps its runtime objects and later builds start from a copy, which make then leaves.
$(COVER_OUT)/builds/%/Vsim: FORCE
	@echo "coverage: build $*"
	@mkdir -p $(@D)
	+@TIMEFORMAT="%U %S"; start=$$SECONDS; \
	keep_runtime() { \
	  [ -d $(COVER_OUT)/runtime ] && return 0; \
	  mkdir -p $(COVER_OUT)/runtime.$*; cp -p $$1/verilated*.o $(COVER_OUT)/runtime.$*/; \
	  mv -T $(COVER_OUT)/runtime.$* $(COVER_OUT)/runtime 2>/dev/null || rm -rf $(COVER_OUT)/runtime.$*; \
	}; \
	{ time { \
	  $(foreach file,$($*.cfiles),{ [ $(@D)/$(basename $(notdir $(file))).o -nt $(file) ] || \
	    { cc -O2 -c -o $(@D)/$(basename $(notdir $(file))).o $(file) && rm -f $@; }; } && ) \
	  verilator $(VERILATOR_COVER) -F $($*.flist) --top-module $($*.top) $($*.options) \
	    $(foreach file,$($*.cfiles),$(abspath $(@D))/$(basename $(notdir $(file))).o) \
	    --prefix Vsim -o Vsim -Mdir $(@D) && \
	  { cp -n $(COVER_OUT)/runtime/verilated*.o $(@D)/ 2>/dev/null || true; } && \
	  $(MAKE) -s -C $(@D) -f Vsim.mk Vsim OPT_FAST=$(COVER_OPT) OPT_GLOBAL=$(COVER_OPT) && \
	  keep_runtime $(@D); \
	} >$(@D)/build.log 2>&1; } 2>$(@D)/cpu \
	  && echo "coverage: built $* ($$((SECONDS - start))s)" \
	  || { rm -f $@; echo "FAIL build $*: $$(grep -m1 -E '%Error|error:' $(@D)/build.log | cut -c1-160)"; }

# Run each test on the binary of its build. A test that passed is kept until its binary or the
# plan changes, and a test that failed runs again.
$(COVER_OUT)/tests/%/passed: $(COVER_OUT)/builds/$$($$*.build)/Vsim $(COVER_OUT)/plan.mk
	@bash dv/cover/run_test.sh $* $(abspath $<) $(COVER_OUT) $($*.args)

report: $(foreach test,$(TESTS),$(COVER_OUT)/tests/$(test)/passed)
	$(file >$(COVER_OUT)/tests.txt,$(TESTS))
	$(file >$(COVER_OUT)/builds.txt,$(BUILDS))
	@python3 dv/cover/coverage_summary.py $(COVER_OUT) $(COVER_GOAL)
