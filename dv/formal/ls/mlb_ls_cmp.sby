# ============================================================================
# mlb_ls_cmp.sby : soc_out selection, hold register and SAFE_OUT
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top mlb_ls_cmp_formal mlb_ls_pkg.sv mlb_ls_out_if.sv mlb_ls_cmp_if.sv mlb_clock_gate.sv mlb_ls_cmp.sv mlb_ls_cmp_formal.sv
prep -top mlb_ls_cmp_formal

[files]
rtl/mlb_ls_pkg.sv
rtl/mlb_ls_out_if.sv
rtl/mlb_ls_cmp_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_ls_cmp.sv
dv/formal/ls/mlb_ls_cmp_formal.sv
