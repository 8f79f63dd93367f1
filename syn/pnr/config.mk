# ============================================================================
# config.mk : OpenROAD flow settings for one ASAP7 layout partition
# ============================================================================

ifeq ($(strip $(UNIT)),)
$(error UNIT is not set, make pnr sets it for every partition)
endif

PNR_HOME      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME     := $(abspath $(PNR_HOME)/../..)

include $(PNR_HOME)/units/$(UNIT).mk

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM               = asap7
export DESIGN_NICKNAME        = $(UNIT)
export VERILOG_INCLUDE_DIRS   = $(REPO_HOME)/rtl/include
export VERILOG_DEFINES        = -DEPC_ASAP7
export SDC_FILE               = $(PNR_HOME)/constraint.sdc
export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE         =
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/keep.tcl

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and macros
# ----------------------------------------------------------------------------
export CORE_ASPECT_RATIO     ?= 1
export CORE_MARGIN           ?= 2

# A partition with more pins than a die sized by utilization can hold sets
# a square die side in um (PNR_DIE_SIDE). The IO placer needs at least 0.1 um
# of perimeter per pin, and the small partitions get about 0.25 um so that
# the pins do not crowd the routing at the edge.
ifneq ($(strip $(PNR_DIE_SIDE)),)
PNR_CORE_END                 := $(shell expr $(PNR_DIE_SIDE) - $(CORE_MARGIN))
export DIE_AREA               = 0 0 $(PNR_DIE_SIDE) $(PNR_DIE_SIDE)
export CORE_AREA              = $(CORE_MARGIN) $(CORE_MARGIN) $(PNR_CORE_END) $(PNR_CORE_END)
export CORE_UTILIZATION       =
else
export CORE_UTILIZATION      ?= 45
endif
export PLACE_DENSITY         ?= 0.60
export MACRO_PLACE_HALO      ?= 2 2
export GDS_ALLOW_EMPTY        = fake.*
export ADDITIONAL_LEFS        = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS        = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Hold is repaired to 5 ps above zero unless a partition asks for more,
# because the routed parasitics take some flop-to-flop paths at BC a few ps
# below what repair on the estimated ones left.
export HOLD_SLACK_MARGIN     ?= 5

# Peak memory of a partition's detailed routing in GB (PNR_MEMORY_GB), which
# run.py reserves so that partitions share the machine without running it out
# of memory. Placement up to global routing is reserved at 15 % of it.

# Constraint settings read by constraint.sdc
export PNR_UNREGISTERED_IN   ?=
export PNR_UNREGISTERED_OUT  ?=
