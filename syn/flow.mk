# =============================================================================
# flow.mk : OpenROAD flow settings shared by every block
# =============================================================================

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# The file list is repository-relative. The ASAP7 clock gate replaces the
# behavioral latch-and-AND wrapper, which the flow would build from a latch,
# and the RAM wrapper's synthesis view places the PDK's macro.
MLB_RTL_FILES     := $(shell grep -v '^\s*\(//\|#\|$$\)' $(MLB_FILE_LIST))
MLB_SYN_FILES     := $(patsubst rtl/mlb_clock_gate.sv,syn/mlb_clock_gate_asap7.sv,$(MLB_RTL_FILES))
export VERILOG_FILES = $(addprefix $(MLB_HOME)/,$(patsubst rtl/mlb_ram_sp.sv,syn/mlb_ram_sp_asap7.sv,$(MLB_SYN_FILES)))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export NUM_CORES         := $(shell nproc)

# Hierarchical synthesis keeps every module that maps to at least one gate
# and lets constants cross the boundaries.
export SYNTH_HIERARCHICAL ?= 0
ifeq ($(SYNTH_HIERARCHICAL),1)
export SYNTH_MINIMUM_KEEP_SIZE = 0
export SYNTH_OPT_HIER          = 1
endif

# -----------------------------------------------------------------------------
# Corners and libraries
# -----------------------------------------------------------------------------
export CORNER         = WC
export CORNERS        = WC BC
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
# Hold is repaired against estimated parasitics, so a few picoseconds of
# margin keep the extracted result clear of zero at the fast corner.
export HOLD_SLACK_MARGIN = 5
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
