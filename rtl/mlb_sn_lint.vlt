// ============================================================================
// mlb_sn_lint.vlt : Verilator lint waivers of the node, each with its reason
// ============================================================================

`verilator_config

// Package constants are shared with the register header, and each build
// reads only the ones its options keep.
lint_off -rule UNUSEDPARAM -file "*/mlb_sn_pkg.sv"

// Interface signal names are SystemVerilog identifiers; Verilator renames
// any that clash with C++ words, so the clash is harmless.
lint_off -rule SYMRSVDWORD -file "*/mlb_mbist_if.sv"

// The bridge's clock and reset are inputs of every build and have no load
// without the bridge.
lint_off -rule UNUSEDSIGNAL -file "*/mlb_sn_top.sv" -match "*unused_input_clock*"

// The collar's read register loads at every edge, so only its bound checker
// needs the read latency.
lint_off -rule UNUSEDPARAM -file "*/mlb_mbist_collar.sv" -match "*READ_LATENCY*"

// A bound checker arms after a reset from declared zeros, since its helper
// flops would otherwise start from random values in simulation.
lint_off -rule PROCASSINIT -file "*/sva/mlb_*_chk.sv" -match "*'armed'*"
lint_off -rule PROCASSINIT -file "*/sva/mlb_*_chk.sv" -match "*'reset_held'*"

// A node built without the scan host or the memory BIST keeps their ports
// and interface signals, which then have no load.
lint_off -rule UNUSEDSIGNAL -file "*/mlb_sn_top.sv" -match "*unused_scan*"
lint_off -rule UNUSEDSIGNAL -file "*/mlb_sn_top.sv" -match "*unused_mbist*"


// The bridge checker arms each clock domain on its own, so its write side
// needs a second pair of arming flops from declared zeros.
lint_off -rule PROCASSINIT -file "*/sva/mlb_sn_bridge_chk.sv" -match "*'write_armed'*"
lint_off -rule PROCASSINIT -file "*/sva/mlb_sn_bridge_chk.sv" -match "*'write_reset_held'*"
