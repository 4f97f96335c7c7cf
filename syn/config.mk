# ============================================================================
# config.mk : layout settings of each unit on ASAP7
# ============================================================================
# The Makefile sets EBL_UNIT, EBL_NETLIST and EBL_SDC for each run.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM               = asap7
export DESIGN_NAME            = $(EBL_UNIT)
export DESIGN_NICKNAME        = $(EBL_UNIT)
export SYNTH_NETLIST_FILES    = $(EBL_NETLIST)
export SDC_FILE               = $(EBL_SDC)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The slow corner is the one that the flow repairs setup against, and the
# fast corner is timed for hold beside it.
export CORNER                 = WC
export CORNERS                = WC BC

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
# The macros have one Liberty view, so it is read at both corners.
EBL_MACROS                    = fakeram7_256x256 fakeram7_64x256 \
                                fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS        = $(foreach macro,$(EBL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS        = $(foreach macro,$(EBL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY        = fake.*

# The platform's 10 um halo is kept, because with 2 um the router left
# spacing faults beside the M4 pins of a column of register files. A unit
# can widen it through EBL_MACRO_HALO.
EBL_MACRO_HALO               ?= 10
export MACRO_PLACE_HALO       = $(EBL_MACRO_HALO) $(EBL_MACRO_HALO)

# A unit can keep its macros EBL_MACRO_INSET um inside the core edge, where
# the port pins are; 0 leaves the macro placer free.
export EBL_MACRO_INSET       ?= 0
export MACRO_PLACEMENT_TCL    = $(dir $(DESIGN_CONFIG))macro_fence.tcl

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION       ?= 40
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY          ?= 0.60

# Units have thousands of port bits for their size, so pins go on two
# layers each way. The Makefile lowers the utilization of a unit whose
# pins need a longer edge.
export IO_PLACER_H            = M4 M6
export IO_PLACER_V            = M5 M7

# ----------------------------------------------------------------------------
# Repair and routing
# ----------------------------------------------------------------------------
export TNS_END_PERCENT        = 100
export HOLD_SLACK_MARGIN      = 5
export SETUP_SLACK_MARGIN     = 0
export ROUTING_LAYER_ADJUSTMENT = 0.45

# ----------------------------------------------------------------------------
# Final report
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL  = $(dir $(DESIGN_CONFIG))signoff.tcl
