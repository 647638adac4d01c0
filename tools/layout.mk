# Layout, equivalence and gate-level commands for the Makefile

# Units synthesized alone at the make pnr size and laid out PNR_JOBS at a time, each with
# PNR_THREADS threads or its own PNR_THREADS_unit, the longest first so that the short ones
# fill in behind them
PNR_UNITS   ?= gob_far gob_side gob_ordtab gob_recenter gob_csr gob_level gob_conflate \
               gob_hazard gob_ingress gob_snap
PNR_DEFINES := GOB_ASAP7 GOB_SIZE_PNR
PNR_THREADS ?= 2
PNR_JOBS    ?= 1

# Synthesis of one unit; the driver adds -top, -out, -stages and -threads
PNR_SYNTH_CMD = gatesyn tools/synth.tcl -list $(RTL_LIST) $(addprefix -file ,$(SYNTH_FILES)) \
  -sdc $(SYNTH_SDC) -platform $(SYNTH_PLATFORM) -effort $(SYNTH_EFFORT) \
  -pin_trees $(SYNTH_PIN_TREES) $(addprefix -D,$(PNR_DEFINES))

# The open flow with the router as its OpenROAD; the driver adds NUM_CORES. The port delays of
# pnr/constraints.sdc are given on a virtual clock, which align_ports.tcl has laypnr align with
# the arrival of the tree at the unit's registers, in a timing mode of each corner. Modes are not
# kept in the .odb, so the script runs after the design is loaded in every step, and in the
# sign-off script as its PRE_SIGNOFF_TCL. The stock flow does not read laypnr's own
# PNR_ALIGN_VIRTUAL_CLOCKS.
PNR_ROUTER      ?= $(shell command -v laypnr)
PNR_ALIGN       := $(CURDIR)/tools/align_ports.tcl
PNR_ALIGN_STEPS := FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT \
                   GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE \
                   DETAIL_ROUTE FILLCELL DENSITY_FILL FINAL_REPORT SIGNOFF
PNR_FLOW_CMD     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_ROUTER) \
  $(foreach step,$(PNR_ALIGN_STEPS),PRE_$(step)_TCL=$(PNR_ALIGN))

# Equivalence of each routed unit with its RTL, with the unit's threads; only exit 0 passes.
# The side stage's proof took 1,200 s at 3 threads on a loaded machine, so allow it twice that
# and more at 2 threads.
EQUIV_BUDGET_S ?= 3600
PNR_EQUIV_CMD   = bash tools/equiv.sh

# Gate-level run of the whole synthesized netlist in the simulator, with the kit's cell models
GATE_SIM_OPTS = -nospecify $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

export PNR_UNITS PNR_JOBS PNR_THREADS PNR_DEFINES PNR_SYNTH_CMD PNR_FLOW_CMD PNR_EQUIV_CMD EQUIV_BUDGET_S
export GATE_SIM_OPTS
