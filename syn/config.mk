# Flow settings for ASAP7

export DESIGN_NICKNAME = gt_tcqf
export DESIGN_NAME ?= gt_tcqf_top
export PLATFORM = asap7

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(abspath $(SYN_DIR)gt_tcqf.sdc)

# Slow corner for synthesis, both corners for timing after layout
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Arrays above this size go to macros through the RAM wrappers
export SYNTH_MEMORY_MAX_BITS = 4096

# Macros of the RAM wrappers, named like their simulation models
MACRO_NAMES := $(basename $(notdir $(wildcard $(SYN_DIR)../rtl/common/macros/*.sv)))
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(FLOW_HOME)/platforms/$(PLATFORM)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(FLOW_HOME)/platforms/$(PLATFORM)/lef/$(m).lef)
# Leave 10 um beside the pin edge of each macro for the wires of its pins
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# Size the die for the pins of a unit laid out alone, and for macro halos
export PRE_FLOORPLAN_TCL = $(abspath $(SYN_DIR)floorplan.tcl)
export PIN_LAYERS = $(IO_PLACER_H) $(IO_PLACER_V)
export PLACE_DENSITY ?= 0.60

# Repair hold with 20 ps to spare, because the fast corner lost a few ps
# between the repair and the routed extraction
export HOLD_SLACK_MARGIN = 20

# Repair slew and hold once more after global routing
export POST_GLOBAL_ROUTE_TCL = $(abspath $(SYN_DIR)global_route_after.tcl)

# Buffer and queue managers
# Their dies are set by the RAM macros and their halos, not by their cells.
# The macro pins are on one vertical edge, so the halo is wide beside that
# edge and narrow above and below, and the macros are packed at a higher
# utilization. The buffer manager routed clean this way on 16.5 % of the
# routing resources.
ifneq ($(filter $(DESIGN_NAME),gt_buffer_manager gt_queue_manager),)
export MACRO_PLACE_HALO = 6 2
export CORE_UTILIZATION = 65
endif

# Ingress gate
# Its 28 port buffers take more area than its 18 cells, which alone set the
# die, so it is placed at a lower utilization.
ifeq ($(DESIGN_NAME),gt_ingress_gate)
export CORE_UTILIZATION = 15
endif
