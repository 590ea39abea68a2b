# one configuration for the top and each unit, chosen by DESIGN_NAME

SYN_DIR     := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

export PLATFORM        = asap7
export DESIGN_NAME    ?= tmc_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^[[:space:]]*\(#\|//\|$$\)' $(PROJECT_DIR)/rtl/tmc_top.f))
export SDC_FILE      = $(SYN_DIR)/tmc_top.sdc

# RAM macros: ADDITIONAL_LEFS, ADDITIONAL_LIBS and ADDITIONAL_GDS
-include $(SYN_DIR)/macros.mk

# slow and fast corners, each with the macros' timing
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# hierarchy and memories
export SYNTH_HIERARCHICAL     = 1
export OPENROAD_HIERARCHICAL  = 1
export SYNTH_MEMORY_MAX_BITS  = 4096

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# room for the halos of the lanes' hash and buffer macros
ifneq ($(filter $(DESIGN_NAME),tmc_clane tmc_dlane),)
export CORE_UTILIZATION = 30
endif

# the RAM trial tops hold little but their macros
ifneq ($(filter tmc_ram_trial%,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 10
endif

# Every macro has its pins on one side, some 210 of them on the 28 um side
# of a register file. A 20 um halo to the sides leaves a channel for the
# wires out of these pins, and the placer may still put two macros back to
# back. Above and below there are no pins, so the macros may stack.
export MACRO_PLACE_HALO = 20 2

# Pins of the write engine take every track, because its 3,600 pins at every
# second track would need a die of twice the perimeter. Elsewhere they keep
# the default spacing, which leaves the router room beside each pin.
ifeq ($(DESIGN_NAME),tmc_axi_wr)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The platform's fake macros have an abstract view only, so the GDS merge
# finds no layout for them.
export GDS_ALLOW_EMPTY = fake.*

# the reset is timed from clock tree synthesis on
export PRE_CTS_TCL = $(SYN_DIR)/time_reset.tcl

# timing repair
export HOLD_SLACK_MARGIN = 20
export TNS_END_PERCENT   = 100

export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl

# The decompression lane's hold buffers crowd the rows at 0.55, and the
# legalizer's moves then cost setup, so the reset input to job_r missed WC
# setup by 19 ps and a history read missed WC hold by 5 ps after routing. A
# looser placement and a wider hold margin met both.
ifeq ($(DESIGN_NAME),tmc_dlane)
export PLACE_DENSITY     = 0.45
export HOLD_SLACK_MARGIN = 40
endif
