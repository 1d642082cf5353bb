# ============================================================================
# mlb_occ.sby : capture pulse count and shift cadence
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top mlb_occ_formal mlb_pkg.sv mlb_occ_if.sv mlb_reg_if.sv mlb_wrap_if.sv mlb_sync.sv mlb_clock_gate.sv mlb_occ.sv mlb_occ_formal.sv
prep -top mlb_occ_formal

[files]
../../rtl/mlb_pkg.sv
../../rtl/mlb_occ_if.sv
../../rtl/mlb_reg_if.sv
../../rtl/mlb_wrap_if.sv
../../rtl/mlb_sync.sv
../../rtl/mlb_clock_gate.sv
../../rtl/mlb_occ.sv
mlb_occ_formal.sv
