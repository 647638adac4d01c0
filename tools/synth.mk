# Synthesis commands for the Makefile

# ASAP7 platform of the open flow, found through its environment
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS  ?= $(shell nproc)
SYNTH_EFFORT   ?= high
SYNTH_SDC      ?= syn/gob_top.sdc
SYNTH_PIN_TREES ?= 4

# The tiled RAM is needed only where the macros are used
SYNTH_FILES    ?= rtl/common/gob_ram_tiled.sv

# $(call SYNTH_CMD,output folder,build options such as -DGOB_SIZE_PNR or -GTOPN_LEVELS=1)
SYNTH_CMD = gatesyn tools/synth.tcl -top gob_top -list $(RTL_LIST) \
  $(addprefix -file ,$(SYNTH_FILES)) -sdc $(SYNTH_SDC) -platform $(SYNTH_PLATFORM) \
  -out $(1) -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) \
  -pin_trees $(SYNTH_PIN_TREES) -DGOB_ASAP7 $(2)
