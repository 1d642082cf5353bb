// ============================================================================
// mlb_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package constants are shared with the register header, and each build
// reads only the ones its options keep.
lint_off -rule UNUSEDPARAM -file "*/mlb_pkg.sv"

// Interface signal names are SystemVerilog identifiers; Verilator renames
// any that clash with C++ words, so the clash is harmless.
lint_off -rule SYMRSVDWORD -file "*/mlb_reg_if.sv"
