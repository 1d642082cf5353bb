# =============================================================================
# ls_config.mk : OpenROAD flow settings for mlb_ls_top on ASAP7
# =============================================================================

MLB_HOME := $(abspath $(dir $(DESIGN_CONFIG))..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = mlb_ls_top
export DESIGN_NICKNAME = mlb_ls

MLB_FILE_LIST        ?= $(MLB_HOME)/rtl/mlb_ls.f
export SDC_FILE       = $(MLB_HOME)/syn/ls_constraints.sdc

# -----------------------------------------------------------------------------
# Checkpoint store macro
# -----------------------------------------------------------------------------
# mlb_ram_sp's synthesis view builds every store from this macro. A build
# without chains leaves it unused, which the flow accepts.
MLB_RAM_MACRO          = fakeram7_256x32
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/$(MLB_RAM_MACRO).lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(MLB_RAM_MACRO).lib

include $(MLB_HOME)/syn/flow.mk
