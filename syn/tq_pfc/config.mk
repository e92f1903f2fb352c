# =============================================================================
# config.mk : OpenROAD flow settings for tq_pfc on ASAP7
# =============================================================================
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= $(abspath $(SYN_DIR)/../../rtl)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM             = asap7
# TQ_UNIT names one unit's module to lay it out alone
export DESIGN_NAME          = $(if $(TQ_UNIT),$(TQ_UNIT),tq_pfc)
export DESIGN_NICKNAME      = $(DESIGN_NAME)

# Sources in the order of the unit lists, then the top list
LIST_FILES  = $(addprefix $(RTL_DIR)/,$(shell grep -v -e '^[-+/]' -e '^[[:space:]]*$$' $(1)))
UNIT_LISTS  = $(addprefix $(RTL_DIR)/,$(shell sed -n 's/^-F[[:space:]]*//p' $(RTL_DIR)/tq_pfc.f))
ifeq ($(TQ_UNIT),)
export VERILOG_FILES        = $(foreach list,$(UNIT_LISTS),$(call LIST_FILES,$(list))) \
                              $(call LIST_FILES,$(RTL_DIR)/tq_pfc.f)
else
export VERILOG_FILES        = $(call LIST_FILES,$(RTL_DIR)/$(TQ_UNIT).f)
endif
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export SDC_FILE             = $(SYN_DIR)/../constraint.sdc

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# Instances and their modules, in the same order
export TQ_UNITS             = u_ctrl u_ingress u_regbuf u_link u_vtxassoc u_puppi u_outsort
export TQ_UNIT_MODULES      = tq_ctrl tq_ingress tq_regbuf tq_link tq_vtxassoc tq_puppi tq_outsort

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE      :=
export SYNTH_HIERARCHICAL   = $(if $(TQ_UNIT),0,1)

# Each unit stays a block for the per-unit report, and the rest is
# flattened. read_slang names a module after its instance.
export SYNTH_KEEP_MODULES   = $(if $(TQ_UNIT),,$(join $(TQ_UNIT_MODULES),$(addprefix $$$(DESIGN_NAME).,$(TQ_UNITS))))
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Timing repair and the final report cover both corners, so hold is
# repaired at BC, where it is tightest.
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Detailed routing moves hold slack by a few picoseconds after the last
# repair, so hold is repaired to 20 ps above zero. Sign-off stays at zero.
export HOLD_SLACK_MARGIN    = 20

# Both repair steps after the clock tree may pad every input for hold
export PRE_CTS_TCL          = $(SYN_DIR)/../repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/../repair_limit.tcl

# -----------------------------------------------------------------------------
# Reduced capacities for layout
# -----------------------------------------------------------------------------
# The full sector is far above what one layout run can place and route, so
# make pnr builds the same RTL with smaller region capacities.
ifeq ($(TQ_SIZE),reduced)
export VERILOG_DEFINES      = -DTQ_NTRK=4 -DTQ_NCH=4 -DTQ_NHAD=2 -DTQ_NEM=2 \
                              -DTQ_NMU=1 -DTQ_NNE=4
endif

# A smaller set, SIZE=small, which make pnr accepts for any unit and the
# layout-capacity top-level test runs beside the reduced set
ifeq ($(TQ_SIZE),small)
export VERILOG_DEFINES      = -DTQ_NTRK=2 -DTQ_NCH=2 -DTQ_NHAD=1 -DTQ_NEM=1 \
                              -DTQ_NMU=1 -DTQ_NNE=2
endif

# -----------------------------------------------------------------------------
# Floorplan and layout
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
# tq_ingress and tq_vtxassoc alone have more pins than a 40 % core has
# room for on its edges
ifeq ($(TQ_UNIT),tq_ingress)
export CORE_UTILIZATION     = 25
endif
ifeq ($(TQ_UNIT),tq_vtxassoc)
export CORE_UTILIZATION     = 15
endif
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.55
