# Layout settings shared by every slice unit

PNR_SETTINGS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

ifeq ($(strip $(DESIGN_NAME)),)
$(error DESIGN_NAME must name the unit to lay out)
endif
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
$(error SYNTH_NETLIST_FILES must name the netlist of $(DESIGN_NAME))
endif

export PLATFORM = asap7
export DESIGN_NAME
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_SETTINGS)/units.sdc

# Slow corner for the steps. The flow reads its libraries alone, and the
# wire-value hook below adds the fast corner in a timing mode of its own.
export CORNER = WC

# Memory macros that the netlist instantiates
UNIT_MACROS := $(sort $(shell sed -nE 's/^ *(fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+) .*/\1/p' $(SYNTH_NETLIST_FILES)))
export ADDITIONAL_LEFS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# The macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. The trackers take a lower density, because at 40% global
# routing overflowed where about 1,100 nets leave the unit along one stretch
# of its edge.
ifeq ($(DESIGN_NAME),kl_trk)
export CORE_UTILIZATION ?= 36
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20

# Keep a little hold and setup margin for the change from estimated to
# extracted wires after routing. Units with macros pad more, because the
# macros ask 50 ps of hold on every input pin, the rows beside their pins
# have no room left for the repair after global routing, and detailed
# routing took up to 16 ps more hold slack than global routing had left at
# the register inputs of kl_data.
# kl_data's hit read register at D0 sits a short path from the macro inputs,
# which then missed hold at the fast corner by up to 9 ps with the margin of
# 40 ps, so the unit repairs with more.
ifeq ($(DESIGN_NAME),kl_data)
export HOLD_SLACK_MARGIN ?= 60
endif
ifneq ($(UNIT_MACROS),)
export HOLD_SLACK_MARGIN ?= 40
endif
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 10

# Hooks
export LAYER_PARASITICS_FILE = $(PNR_SETTINGS)/corner_modes.tcl
export POST_FLOORPLAN_TCL = $(PNR_SETTINGS)/floorplan_post.tcl
export POST_CTS_TCL = $(PNR_SETTINGS)/cts_post.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS)/final_post.tcl
