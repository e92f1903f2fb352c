# =============================================================================
# config.mk : OpenROAD flow settings for tq_pvfind on ASAP7
# =============================================================================
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= $(abspath $(SYN_DIR)/../../rtl)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM             = asap7
# TQ_UNIT names one unit's module to lay it out alone
export DESIGN_NAME          = $(if $(TQ_UNIT),$(TQ_UNIT),tq_pvfind)
export DESIGN_NICKNAME      = $(DESIGN_NAME)

# Sources in the order of the unit lists, then the top list
LIST_FILES  = $(addprefix $(RTL_DIR)/,$(shell grep -v -e '^[-+/]' -e '^[[:space:]]*$$' $(1)))
UNIT_LISTS  = $(addprefix $(RTL_DIR)/,$(shell sed -n 's/^-F[[:space:]]*//p' $(RTL_DIR)/tq_pvfind.f))
ifeq ($(TQ_UNIT),)
export VERILOG_FILES        = $(foreach list,$(UNIT_LISTS),$(call LIST_FILES,$(list))) \
                              $(call LIST_FILES,$(RTL_DIR)/tq_pvfind.f)
else
export VERILOG_FILES        = $(call LIST_FILES,$(RTL_DIR)/$(TQ_UNIT).f)
endif
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export SDC_FILE             = $(SYN_DIR)/../constraint.sdc

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# Instances and their modules, in the same order
export TQ_UNITS             = u_ctrl u_ingress u_hist u_peak
export TQ_UNIT_MODULES      = tq_pv_ctrl tq_pv_ingress tq_pv_hist tq_pv_peak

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
# Reduced size for layout
# -----------------------------------------------------------------------------
# Two 256-bin histograms and the window sums come to about 150,000 cells, so
# make pnr lays the whole block out with 32 bins of 32 z0 LSB.
ifeq ($(TQ_SIZE),reduced)
export VERILOG_DEFINES      = -DTQV_BIN_SHIFT=5
endif

# -----------------------------------------------------------------------------
# Floorplan and layout
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.55
