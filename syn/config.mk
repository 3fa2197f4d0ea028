GV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# one configuration for every unit, named on the command line as DESIGN_NAME
export PLATFORM = asap7
export DESIGN_NAME ?= gv_venc_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# the netlist of make synth stands in for the flow's own synthesis
export SYNTH_NETLIST_FILES ?= $(GV_ROOT)/build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(GV_ROOT)/syn/gv_venc.sdc

# macros behind the RAM wrappers, by the names of the platform's views
RAM_MACROS ?= $(basename $(notdir $(wildcard $(GV_ROOT)/rtl/common/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 10 10
export POST_MACRO_PLACE_TCL = $(GV_ROOT)/syn/macro_place.tcl
# metal 5 blocked inside the macro pin edges once the supply grid is drawn
export PRE_GLOBAL_ROUTE_TCL = $(GV_ROOT)/syn/macro_pins.tcl
# macros are not drawn to the die edge, where they trapped the pins on metal 4
export RTLMP_BOUNDARY_WT = 0
export GDS_ALLOW_EMPTY = fake.*

# timed at the slow corner and checked at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# a low utilization, because pin access at the macro edges needs the room
export CORE_UTILIZATION ?= 25
# lower still where the unit's pins need a longer die edge
export PRE_FLOORPLAN_TCL = $(GV_ROOT)/syn/floorplan.tcl
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60
export HOLD_SLACK_MARGIN ?= 20
export POST_CTS_TCL = $(GV_ROOT)/syn/cts.tcl
export POST_GLOBAL_ROUTE_TCL = $(GV_ROOT)/syn/global_route.tcl
