# Layout settings of one block

PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# Block and netlist
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_BLOCK)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)/constraints.sdc
export CLOCK_PERIOD        = $(PNR_CLOCK_PERIOD)

# Corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
ifneq ($(strip $(PNR_MACROS)),)
export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
endif

# Floorplan
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60

# Let pins take every track, because most units have far more ports than their area would carry
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Steps added to the flow
export PRE_CTS_TCL           = $(PNR_DIR)/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/report_figures.tcl
