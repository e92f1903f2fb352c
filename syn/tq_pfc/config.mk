# =============================================================================
# config.mk : OpenROAD flow settings for tq_pfc on ASAP7
# =============================================================================
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= $(abspath $(SYN_DIR)/../rtl)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = tq_pfc
export DESIGN_NICKNAME      = tq_pfc

# Sources in the order of rtl/tq_pfc.f and its unit lists
LIST_FILES  = $(addprefix $(RTL_DIR)/,$(shell grep -v -e '^[-+/]' -e '^[[:space:]]*$$' $(1)))
UNIT_LISTS  = $(addprefix $(RTL_DIR)/,$(shell sed -n 's/^-F[[:space:]]*//p' $(RTL_DIR)/tq_pfc.f))
export VERILOG_FILES        = $(foreach list,$(UNIT_LISTS),$(call LIST_FILES,$(list))) \
                              $(call LIST_FILES,$(RTL_DIR)/tq_pfc.f)
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export SDC_FILE             = $(SYN_DIR)/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE      :=
export SYNTH_HIERARCHICAL   = 1

# Keep the seven units as blocks for the per-unit report and flatten the rest.
# read_slang names each unit after its instance.
UNITS                       = ctrl ingress regbuf link vtxassoc puppi outsort
export SYNTH_KEEP_MODULES   = $(foreach unit,$(UNITS),tq_$(unit)$$tq_pfc.u_$(unit))
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Reduced capacities for layout
# -----------------------------------------------------------------------------
# The full sector is far above what one layout run can place and route, so
# make pnr builds the same RTL with smaller region capacities.
ifeq ($(TQ_SIZE),reduced)
export VERILOG_DEFINES      = -DTQ_NTRK=6 -DTQ_NCH=6 -DTQ_NHAD=4 -DTQ_NEM=4 \
                              -DTQ_NMU=1 -DTQ_NNE=8
endif

# -----------------------------------------------------------------------------
# Floorplan and layout
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.55
