# =============================================================================
# config.mk : OpenROAD flow settings for mlb_top on ASAP7
# =============================================================================

MLB_HOME := $(abspath $(dir $(DESIGN_CONFIG))..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = mlb_top
export DESIGN_NICKNAME = mlb

MLB_FILE_LIST        ?= $(MLB_HOME)/rtl/mlb_noedt.f
export SDC_FILE       = $(MLB_HOME)/syn/constraints.sdc

export VERILOG_TOP_PARAMS ?= EDT_EN 0

include $(MLB_HOME)/syn/flow.mk

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Flat synthesis keeps only the boundary register apart, so the controller
# total excludes it without losing cross-unit optimization.
ifneq ($(SYNTH_HIERARCHICAL),1)
export SYNTH_KEEP_MODULES = mlb_wbr$$mlb_top.u_wbr
endif
