# DESIGN
# UNIT and UNIT_NETLIST come from make pnr, one unit and its own netlist.
export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)

CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES       = $(UNIT_NETLIST)
export SDC_FILE            = $(CONFIG_DIR)/../jsd_top.sdc

# MACROS
# Only the macros that the netlist instantiates are read.
UNIT_MACROS := $(sort $(shell grep -ohE '^[[:space:]]*fake(ram|regfile)[0-9a-z_]+' $(UNIT_NETLIST)))
export ADDITIONAL_LEFS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The script places every macro, so the automatic placer finds none left.
export MACRO_PLACEMENT_TCL = $(CONFIG_DIR)/place_macros.tcl

# Rows stop 6 um left and right of each macro, which leaves a strip free of
# cells and their rails in front of the pins for the router to fan them out.
export MACRO_ROWS_HALO_X = 6

# CORNERS
# The macros have one Liberty view each, which serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# A unit with macros gets a wider margin, which keeps a port channel wide
# enough for its buses around the macro columns, and a lower utilization for the
# cells that crowd at the macro pins. A unit without
# macros is bounded by its pins instead (the dispatcher has 4,231, which need
# a die perimeter of 406 um at half the tracks), so it gets a sparser core.
export CORE_ASPECT_RATIO = 1
ifeq ($(UNIT_MACROS),)
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.65
export CORE_MARGIN      = 2
else
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.55
export CORE_MARGIN      = 25
endif

# TIMING REPAIR
# jsd_dma drives the data pins of its read buffer macros straight from the
# AXI read data ports, and each QR step writes its column buffer macros
# straight from its column data ports. Repaired with 10 ps, these paths ended
# 0.2 ps (jsd_dma) and 0.9 ps (step 2) short of hold at BC after routing, so
# those units are repaired with 25 ps.
export SETUP_SLACK_MARGIN = 0
ifneq ($(filter jsd_dma jsd_qrd_step,$(UNIT)),)
export HOLD_SLACK_MARGIN  = 25
else
export HOLD_SLACK_MARGIN  = 10
endif

# REPORTS
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)/report_corners.tcl
