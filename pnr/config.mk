# Layout settings of each unit at the make pnr size

export PLATFORM    = asap7
export DESIGN_NAME ?= gob_top

# The netlist comes from synthesis, so the flow only copies it
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export SDC_FILE            = $(PNR_HOME)/constraints.sdc

# Register-file macros of the RAM wrapper, at both corners
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for repair, both corners for the sign-off figures
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Pins on every track of two layers each way
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Square core sized by the cell area of synthesis (PNR_AREA, um2) at PNR_UTILIZATION, widened
# where the port bits (PNR_PINS) need more edge than that, and widened again until the
# PNR_MACROS macros fit. Columns of macros may take no more than 80% of the width, and bands of
# macros no more than 60% of the height, to leave the cells a block of rows between them.
# A unit that reads the slot pipeline has over 5,000 input bits, so most small units are sized by
# their pins. PNR_PINS_PER_UM is what the edge is planned to hold, about half the tracks of the
# four pin layers. A macro is 8.36 um wide plus its channel (PNR_MACRO_CHANNEL) and 33.6 um
# tall, and a column or band repeats every 35.76 um.
PNR_AREA        ?= 1000
PNR_PINS        ?= 0
PNR_MACROS      ?= 0
PNR_UTILIZATION ?= 0.35
PNR_PINS_PER_UM ?= 20
PNR_MARGIN      ?= 2

# Macros in columns from the right edge, except in the level store and the far store, whose
# cores are set by their macros. In columns every wire between their cells and the far columns
# crossed the near ones on M6, where the router left 500 violations in the level store and 622
# in the far store. In bands along the top and bottom edges the wires leave across the macros on
# M5 and M7.
export PNR_MACRO_CHANNEL     = 12
export PNR_MACRO_ARRANGEMENT = columns
ifneq ($(filter $(DESIGN_NAME),gob_level gob_far),)
  export PNR_MACRO_ARRANGEMENT = bands
endif

# Give the far store 16 um channels. With 12 um its router stopped with 711 violations at the
# macro pins of its upper bands, after a netlist change of 101 cells that left its own RTL alone,
# where it had routed clean before.
ifeq ($(DESIGN_NAME),gob_far)
  export PNR_MACRO_CHANNEL = 16
endif

# Keep the far store's cells in the rows between its bands. Left free, its placer put every cell
# in the channels and edge strips of the bands, and global routing overflowed on M6 there.
ifeq ($(DESIGN_NAME),gob_far)
  export PNR_CLEAR_BANDS = 1
endif
PNR_CORE_SIDE := $(shell awk -v area=$(PNR_AREA) -v pins=$(PNR_PINS) -v macros=$(PNR_MACROS) \
  -v use=$(PNR_UTILIZATION) -v density=$(PNR_PINS_PER_UM) -v channel=$(PNR_MACRO_CHANNEL) \
  -v arrangement=$(PNR_MACRO_ARRANGEMENT) \
  'BEGIN { side = int(sqrt(area / use)) + 1; edge = pins / (4 * density); \
           if (edge > side) side = int(edge) + 1; \
           while (macros > 0) { \
             if (arrangement == "bands") { \
               per_band = int((side - 4) / (8.36 + channel)); \
               if (per_band > 0) { bands = int((macros + per_band - 1) / per_band); \
                 if (bands * 35.76 <= 0.6 * side) break } \
             } else { \
               per_column = int((side - 4) / 35.76); \
               if (per_column > 0) { columns = int((macros + per_column - 1) / per_column); \
                 if (columns * (8.36 + channel) <= 0.8 * side) break } \
             } \
             side++ } \
           printf "%d", side }')
PNR_CORE_TOP := $(shell echo $$(( $(PNR_CORE_SIDE) + $(PNR_MARGIN) )))
PNR_DIE_SIDE := $(shell echo $$(( $(PNR_CORE_SIDE) + 2 * $(PNR_MARGIN) )))
export DIE_AREA  = 0 0 $(PNR_DIE_SIDE) $(PNR_DIE_SIDE)
export CORE_AREA = $(PNR_MARGIN) $(PNR_MARGIN) $(PNR_CORE_TOP) $(PNR_CORE_TOP)
export PLACE_DENSITY       ?= 0.60
export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macros.tcl

# Repair
export POST_CTS_TCL       = $(PNR_HOME)/hold.tcl
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100

# Stop the detailed router after 30 passes, so a layout that will not close ends in minutes
export DETAILED_ROUTE_END_ITERATION = 30
