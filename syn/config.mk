SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# DESIGN
# UNIT names the module and UNIT_NETLIST its netlist from synthesis.
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(SYN_DIR)/chb.sdc

# MACROS
# The RAM macros are those that syn/models has a simulation model of. They have no
# GDS and one Liberty corner, which both corners read.
CHB_MACRO_NAMES := $(basename $(notdir $(wildcard $(SYN_DIR)/models/*.sv)))

# Layout reads the views of the macros that syn/macro_lef.py writes into
# MACRO_LEF_DIR, with their obstructions over the whole outline.
ifeq ($(MACRO_LEF_DIR),)
$(error MACRO_LEF_DIR is not set)
endif
export ADDITIONAL_LEFS = $(foreach macro,$(CHB_MACRO_NAMES),$(MACRO_LEF_DIR)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CHB_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# Slow corner (SS, 0.63 V, 100 C) for the flow, fast corner (FF, 0.77 V, 25 C) for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The resequencer's 88 register-file macros left the router too few tracks between
# them with a 2 um halo, so that unit gets a wider halo for channels between the
# macros and a lower utilization for the die that these need.
ifeq ($(UNIT),chb_reseq)
export MACRO_PLACE_HALO = 5 5
export CORE_UTILIZATION = 25
endif

# Detailed routing took 10 ps of hold at the fast corner from a path of the segmenter that
# the repair after global routing had left at 7.8 ps, so its repairs aim 15 ps past zero.
ifeq ($(UNIT),chb_segmenter)
export HOLD_SLACK_MARGIN = 15
endif

# The grant scheduler of the egress credit unit crowds the middle of its die. Its layout
# on the three-register rate sum left 3,598 global routing overflows, mostly on M6, and
# 73 DRC violations after detailed routing, so its cells are spread more evenly.
ifeq ($(UNIT),chb_egress_credit)
export PLACE_DENSITY = 0.50
endif

# The control-cell engine has 34,624 ports, a control cell in and out per link and the
# reachability of every destination. Place_pins needs a die perimeter of 1,662 um for them
# at one pin per track, so the unit gets a die of about 460 um instead of 250 um.
# Its repairs aim 15 ps past zero at hold, because a layout missed hold by 5.5 ps on the
# write data of its receive queue and by 5.1 ps on the message stage behind its ports.
ifeq ($(UNIT),chb_ctrl_engine)
export CORE_UTILIZATION = 12
export HOLD_SLACK_MARGIN = 15
endif

# A unit has thousands of ports, more than every second track of a small die gives.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# HOOKS
export POST_FLOORPLAN_TCL = $(SYN_DIR)/port_delays.tcl
export POST_CTS_TCL = $(SYN_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl
