# ============================================================================
# mlb_wbr.sby : wrapper transparency and update stage
# ============================================================================

[tasks]
prove par
cover par
prove_nopar prove nopar

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -sv -formal mlb_step_formal.sv
par: read_slang --top mlb_wbr_formal mlb_pkg.sv mlb_wrap_if.sv mlb_racc_if.sv mlb_sync.sv mlb_clock_gate.sv mlb_wsp.sv mlb_wbr_cell.sv mlb_wbr.sv mlb_wbr_formal.sv
nopar: read_slang -G PAR_PORT_EN=0 --top mlb_wbr_formal mlb_pkg.sv mlb_wrap_if.sv mlb_racc_if.sv mlb_sync.sv mlb_clock_gate.sv mlb_wsp.sv mlb_wbr_cell.sv mlb_wbr.sv mlb_wbr_formal.sv
prep -top mlb_wbr_formal

[files]
../../rtl/mlb_pkg.sv
../../rtl/mlb_wrap_if.sv
../../rtl/mlb_racc_if.sv
../../rtl/mlb_sync.sv
../../rtl/mlb_clock_gate.sv
../../rtl/mlb_wsp.sv
../../rtl/mlb_wbr_cell.sv
../../rtl/mlb_wbr.sv
mlb_step_formal.sv
mlb_wbr_formal.sv
