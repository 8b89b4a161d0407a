# Layout of one unit of Murray-MFB on ASAP7, under OpenROAD-flow-scripts
# The Makefile sets DESIGN_NAME, MFB_SYN_DIR and MFB_LAYOUT_MACROS, and places the
# synthesized netlist and the constraints in the results folder before the flow starts.

export PLATFORM = asap7
export DESIGN_NICKNAME = mfb_$(MFB_LAYOUT_BUILD)_$(DESIGN_NAME)
export SDC_FILE = $(MFB_SYN_DIR)/mfb.sdc
export VERILOG_FILES =

# RAM macros behind the wrappers
export ADDITIONAL_LEFS = $(foreach macro,$(MFB_LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MFB_LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold is repaired against the fast corner with a little margin for the router's detours
ifeq ($(DESIGN_NAME)-$(MFB_LAYOUT_BUILD),mfb_clus-large)
# The large clustering unit's candidate FIFO macro sits far from its read flops, and the clock skew between them
# left hold at the slow corner 8 ps short with the usual margin, so hold is repaired with more margin there.
export HOLD_SLACK_MARGIN ?= 60
endif
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0
