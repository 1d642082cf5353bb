// ============================================================================
// mlb_ls_lint.vlt : Verilator lint waivers of the lockstep subsystem
// ============================================================================

`verilator_config

// Package constants are shared with the register header, and each unit
// reads only the ones it needs.
lint_off -rule UNUSEDPARAM -file "*/mlb_ls_pkg.sv"

// A bound checker arms after a reset from declared zeros, since its helper
// flops would otherwise start from random values in simulation.
lint_off -rule PROCASSINIT -file "*/sva/mlb_ls_*_chk.sv" -match "*'armed'*"
lint_off -rule PROCASSINIT -file "*/sva/mlb_ls_*_chk.sv" -match "*'reset_held'*"

// Interface signal names are SystemVerilog identifiers, and Verilator
// renames any that clash with C++ words, so the clash is harmless.
lint_off -rule SYMRSVDWORD -file "*/mlb_ls_cmp_if.sv"

// A build without chains keeps the shift interface, whose restore request
// then has no load.
lint_off -rule UNUSEDSIGNAL -file "*/mlb_ls_shift_if.sv" -match "*'restore'*"
