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

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The macro is 42 um tall, which a core sized from CORE_UTILIZATION would
# not hold, so the die is given outright. The automatic macro placer puts the
# macro against a core edge with its pins towards the logic, inside the halo
# of syn/flow.mk, and the platform's default grid straps its M4 power pins.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 44 54
export CORE_AREA        = 2 2 42 52

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
# The clock tree is built without sink clustering. That takes one buffer
# level off the path to the flops, so the SoC-side inputs need fewer hold
# buffers against the shorter insertion delay. They still need more than
# the repair's default allowance of 20 % of the instances, so the repair
# steps after the clock tree and global route may add up to 40 %.
export CTS_ARGS               = -repair_clock_nets
export MLB_MAX_BUFFER_PERCENT = 40
export PRE_CTS_TCL            = $(MLB_HOME)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(MLB_HOME)/syn/hold_repair.tcl
