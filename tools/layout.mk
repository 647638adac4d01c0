# Layout, equivalence and gate-level commands for the Makefile

# Units laid out one by one, each synthesized alone at the make pnr size
PNR_UNITS   ?= gob_snap gob_csr gob_ingress gob_conflate gob_hazard gob_recenter gob_far \
               gob_level gob_ordtab gob_side
PNR_DEFINES := GOB_ASAP7 GOB_SIZE_PNR
PNR_THREADS ?= 2

# Synthesis of one unit; the driver adds -top, -out and -stages
PNR_SYNTH_CMD = gatesyn tools/synth.tcl -list $(RTL_LIST) $(addprefix -file ,$(SYNTH_FILES)) \
  -sdc $(SYNTH_SDC) -platform $(SYNTH_PLATFORM) -threads $(PNR_THREADS) -effort $(SYNTH_EFFORT) \
  -pin_trees $(SYNTH_PIN_TREES) $(addprefix -D,$(PNR_DEFINES))

# The open flow with the router as its OpenROAD
PNR_ROUTER   ?= $(shell command -v laypnr)
PNR_FLOW_CMD  = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_ROUTER) \
  NUM_CORES=$(PNR_THREADS)

# Equivalence of each routed unit with its RTL; only exit 0 passes
EQUIV_BUDGET_S ?= 1800
EQUIV_THREADS  ?= $(PNR_THREADS)
PNR_EQUIV_CMD   = bash tools/equiv.sh

# Gate-level run of the whole synthesized netlist in the simulator, with the kit's cell models
GATE_SIM_OPTS = -nospecify $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

export PNR_UNITS PNR_DEFINES PNR_SYNTH_CMD PNR_FLOW_CMD PNR_EQUIV_CMD EQUIV_BUDGET_S EQUIV_THREADS
export GATE_SIM_OPTS
