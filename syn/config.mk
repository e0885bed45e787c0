# Layout at 4 ports and 2 planes
SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
IP_ROOT  := $(abspath $(SYN_DIR)/..)

export PLATFORM           = asap7
# Lay out the whole switch or one unit as the top
PNR_TOP                  ?= ins_switch
export DESIGN_NAME        = $(PNR_TOP)
export DESIGN_NICKNAME    = $(PNR_TOP)

# Design sources and size
export VERILOG_FILES      = $(addprefix $(IP_ROOT)/,$(shell grep -v '^\s*$$' $(IP_ROOT)/rtl/ins_switch.f))
export VERILOG_DEFINES    = -DSYNTHESIS -DINS_RAM_MACROS
PLANE_MODULES             = ins_switch ins_ibuf ins_seq ins_reseq ins_bal ins_cong ins_mgmt
export VERILOG_TOP_PARAMS = NUM_PORTS 4 $(if $(filter $(PNR_TOP),$(PLANE_MODULES)),NUM_PLANES 2)
export SDC_FILE           = $(SYN_DIR)/ins_switch.sdc

# Every macro the RAM wrappers can choose
RAM_MACROS                = fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 \
                            fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS    = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# Slow and fast corners
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION   = 30
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.55

# Hold repair with more buffers after the clock tree
export POST_CTS_TCL       = $(SYN_DIR)/post_cts.tcl

# Hold repair with no margin, unless a unit's own settings give one
export HOLD_SLACK_MARGIN  = 0

# Pins on every track, because a unit as top has thousands of ports on a small die
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# Settings of one unit laid out as the top
-include $(SYN_DIR)/$(PNR_TOP).mk
