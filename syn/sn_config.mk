# =============================================================================
# sn_config.mk : OpenROAD flow settings for mlb_sn_top on ASAP7
# =============================================================================

MLB_HOME := $(abspath $(dir $(DESIGN_CONFIG))..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = mlb_sn_top
export DESIGN_NICKNAME = mlb_sn

MLB_FILE_LIST        ?= $(MLB_HOME)/rtl/mlb_sn.f
export SDC_FILE       = $(MLB_HOME)/syn/sn_constraints.sdc

# The SDC times the bus inputs on sn_in_clk only in builds with the bridge
export SN_IN_ASYNC = $(if $(findstring IN_ASYNC 1,$(strip $(VERILOG_TOP_PARAMS))),1,0)

include $(MLB_HOME)/syn/flow.mk
