# Gairdner-OBE build and test

BUILD_DIR ?= build
export BUILD_DIR

include tools/tools.mk
include tools/synth.mk
include tools/layout.mk

RTL_LIST  := rtl/gob.f
CHK_LIST  := rtl/gob_chk.f
LINT_VLT  := rtl/gob_lint.vlt

# slang waivers: the package serves every size set, so each build leaves some of it unused, and
# the second read port outputs of RAMs that do not use it are left open on purpose
SLANG_WARN := -Werror -Weverything -Wno-unused-def -Wno-unused-package-parameter \
              -Wno-unused-package-typedef -Wno-empty-output-connection

# The no-far build leaves open the far store's and the recentering engines' ends of their
# interfaces, and their packages unused. Slang still counts reads in generate branches that are
# not built, so these classes are waived for that build only. Verilator's UNDRIVEN check, which
# is not waived, still catches a unit that reads an open signal there.
SLANG_WARN_nofar := -Wno-unassigned-variable -Wno-unused-but-set-variable -Wno-unused-variable \
                    -Wno-unused-package-subroutine

# Shipped builds: name and options
BUILDS          := default nofar tob pnr
OPTS_default    :=
OPTS_nofar      := -GFAR_LEVELS=0
OPTS_tob        := -GTOPN_LEVELS=1
OPTS_pnr        := -DGOB_SIZE_PNR

.PHONY: all lint lint-format test elab coverage coverage-ci mutants mutants-draw mutants-redraw synth pnr gate formal clean help $(addprefix lint-,$(BUILDS)) $(addprefix synth-,$(BUILDS))

all: lint test elab

help:
	@echo "make lint   Verilator -Wall and slang on every shipped build"
	@echo "make test   unit and top-level tests in the simulator"
	@echo "make elab   synthesis lint of the whole design"
	@echo "make coverage  line, branch and cover point coverage of the RTL in Verilator, every test"
	@echo "make coverage-ci  the same on the top-level tests of dv/cover/ci_tests.list, as CI runs it"
	@echo "make mutants  the one-line RTL faults of dv/mutants/mutants.tsv against their tests or proofs"
	@echo "make synth  synthesis and timing of every shipped build for ASAP7 (outside CI)"
	@echo "make pnr    layout, sign-off timing, equivalence and gate-level run at the make pnr size (outside CI)"
	@echo "make formal  SymbiYosys proofs at the formal size (FORMAL_SET=ci for the CI set)"

lint: $(addprefix lint-,$(BUILDS)) lint-format

# Every RTL, checker and testbench file must be formatted with the flags of verible.flags
FORMAT_FILES = $(shell git ls-files '*.sv' '*.svh' 2>/dev/null || find rtl dv -name '*.sv' -o -name '*.svh')

lint-format:
	@echo "lint: Verible format of $(words $(FORMAT_FILES)) files"
	@bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --flagfile=verible.flags --verify "$$f" >/dev/null 2>&1 \
	    || { echo "not formatted: $$f"; bad=1; }; \
	done; \
	[ $$bad -eq 0 ] && echo "PASS lint-format" || { echo "FAIL lint-format"; exit 1; }

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: build $* (Verilator)"
	@verilator --lint-only -Wall $(LINT_VLT) -F $(RTL_LIST) -F $(CHK_LIST) --top-module gob_top $(OPTS_$*) \
	  && echo "PASS lint-verilator-$*" || { echo "FAIL lint-verilator-$*"; exit 1; }
	@echo "lint: build $* (slang)"
	@slang -q --error-limit 20 $(SLANG_WARN) $(SLANG_WARN_$*) -F $(RTL_LIST) -F $(CHK_LIST) --top gob_top $(subst -G,-G ,$(OPTS_$*)) \
	  && echo "PASS lint-slang-$*" || { echo "FAIL lint-slang-$*"; exit 1; }

TEST_LISTS := dv/unit/units.list dv/tests/tests.list

# Each build of the lists is compiled once and its tests run on its binary. Tests that start
# from a random two-state state (rinit) are compiled one by one, because that start is an option
# of the compile.
test:
	@mkdir -p $(BUILD_DIR)
	@cat $(wildcard $(TEST_LISTS)) >$(BUILD_DIR)/tests.list
	@SIM_BUILD=once bash tools/run_tests.sh $(BUILD_DIR)/tests.list doc/known_issues.rst

# Coverage runs every test list unless COVER_LISTS names others, with as many jobs as the
# machine has cores unless JOBS is set
COVER_LISTS ?= $(TEST_LISTS)

coverage:
	@$(MAKE) --no-print-directory -f dv/cover/coverage.mk -j$${JOBS:-$$(nproc)} \
	  COVER_LISTS="$(COVER_LISTS)"

# CI runs the top-level tests of the default testbench at the default, make pnr and formal
# sizes that dv/cover/ci_tests.list names. They reach every point that all the tests of these
# builds but the long measurement tests reach. COVER_CI_TESTS=% runs all of those again,
# for a new pick.
COVER_CI_BUILDS := tb_tb_tb tb_tb_tb_GOB_SIZE_PNR tb_tb_tb_GOB_SIZE_FORMAL
COVER_CI_SKIP   := throughput% rc_random_latency% rc_drain_jump%
COVER_CI_TESTS  ?= $(shell grep -vE '^\s*(\#|$$)' dv/cover/ci_tests.list)

coverage-ci:
	@test -n "$(COVER_CI_TESTS)" || { echo "FAIL coverage-ci: no test in dv/cover/ci_tests.list"; exit 1; }
	@for test in $(COVER_CI_TESTS); do \
	  case "$$test" in *%*) continue ;; esac; \
	  cat $(TEST_LISTS) | grep -q "^$$test[[:space:]]" \
	    || { echo "FAIL coverage-ci: $$test is in no test list"; exit 1; }; \
	done
	@$(MAKE) --no-print-directory coverage COVER_BUILDS="$(COVER_CI_BUILDS)" \
	  COVER_SKIP="$(COVER_CI_SKIP)" COVER_TESTS="$(COVER_CI_TESTS)"

# Each row of the mutant table runs in its own copy of the sources, after a clean run of its test
mutants:
	@rm -rf $(BUILD_DIR)/mutants
	@mkdir -p $(BUILD_DIR)/mutants
	@$(MAKE) --no-print-directory -k -f dv/mutants/mutants.mk -j$${JOBS:-2} rows; \
	  $(MAKE) --no-print-directory -f dv/mutants/mutants.mk tally

mutants-draw mutants-redraw: mutants-%:
	@mkdir -p $(BUILD_DIR)/mutants
	@$(MAKE) --no-print-directory -f dv/mutants/mutants.mk $*

elab:
	@echo "elab: synthesis lint of gob_top"
	@mkdir -p $(BUILD_DIR)/elab
	@$(ELAB_CMD) -F $(RTL_LIST) >$(BUILD_DIR)/elab/log 2>&1 \
	  && echo "PASS elab" || { tail -40 $(BUILD_DIR)/elab/log; echo "FAIL elab"; exit 1; }

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@echo "synth: build $*"
	@mkdir -p $(BUILD_DIR)/synth/$*
	@$(call SYNTH_CMD,$(BUILD_DIR)/synth/$*,$(OPTS_$*)) >$(BUILD_DIR)/synth/$*/log 2>&1 \
	  || { tail -20 $(BUILD_DIR)/synth/$*/log; echo "FAIL synth-$*"; exit 1; }
	@cat $(BUILD_DIR)/synth/$*/summary.txt

# Each unit is synthesized alone, laid out, timed at both corners and proved equal to its RTL;
# the whole netlist of the make pnr size then runs one top-level test from unknown values,
# unless PNR_GATE=0 leaves it for a later run
PNR_NETLIST_ALL := $(BUILD_DIR)/synth/pnr/gob_top.v
PNR_GATE ?= 1

pnr:
	@mkdir -p $(BUILD_DIR)/pnr
	@status=0; \
	bash pnr/run_pnr.sh || status=1; \
	if [ "$(PNR_GATE)" = 1 ]; then \
	  $(MAKE) --no-print-directory gate || status=1; \
	else \
	  echo "pnr: the gate-level run is left out (PNR_GATE=$(PNR_GATE))"; \
	fi; \
	exit $$status

$(PNR_NETLIST_ALL):
	@$(MAKE) --no-print-directory synth-pnr

gate: $(PNR_NETLIST_ALL)
	@mkdir -p $(BUILD_DIR)/gate
	@GATE_NETLIST=$(PNR_NETLIST_ALL) bash dv/gate/run_gate.sh

# Proof tasks of the chosen set, longest first, run in parallel up to the machine's cores
FORMAL_SET ?= full
FORMAL_JOBS ?= $(shell nproc)
FORMAL_TASKS := $(shell awk -v set=$(FORMAL_SET) '!/^\#/ && NF > 2 { for (i = 3; i <= NF; i++) if ($$i == set) print $$1 "." $$2 }' dv/formal/tasks.list)

formal:
	@test -n "$(FORMAL_TASKS)" || { echo "FAIL formal: no task in set $(FORMAL_SET)"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal.,$(FORMAL_TASKS))
	@bash dv/formal/run_formal.sh summary $(FORMAL_TASKS) || { echo "FAIL formal, set $(FORMAL_SET)"; exit 1; }

formal.%:
	@bash dv/formal/run_formal.sh run $*

clean:
	rm -rf $(BUILD_DIR)
