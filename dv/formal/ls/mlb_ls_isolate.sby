# ============================================================================
# mlb_ls_isolate.sby : SAFE_OUT from rollback entry, in fatal and in reset
# ============================================================================

[tasks]
prove_d1 prove d1
prove_d2 prove d2
prove_d3 prove d3
cover_d2 cover d2

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d1: read_slang -G DELAY=1 --top mlb_ls_isolate_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_cmp_if.sv mlb_ls_shift_if.sv mlb_ls_reg_if.sv mlb_clock_gate.sv mlb_ls_stagger.sv mlb_ls_cmp.sv mlb_ls_seq.sv mlb_ls_isolate_formal.sv
d2: read_slang -G DELAY=2 --top mlb_ls_isolate_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_cmp_if.sv mlb_ls_shift_if.sv mlb_ls_reg_if.sv mlb_clock_gate.sv mlb_ls_stagger.sv mlb_ls_cmp.sv mlb_ls_seq.sv mlb_ls_isolate_formal.sv
d3: read_slang -G DELAY=3 --top mlb_ls_isolate_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_cmp_if.sv mlb_ls_shift_if.sv mlb_ls_reg_if.sv mlb_clock_gate.sv mlb_ls_stagger.sv mlb_ls_cmp.sv mlb_ls_seq.sv mlb_ls_isolate_formal.sv
prep -top mlb_ls_isolate_formal

[files]
rtl/mlb_ls_pkg.sv
rtl/mlb_ls_line_if.sv
rtl/mlb_ls_out_if.sv
rtl/mlb_ls_cmp_if.sv
rtl/mlb_ls_shift_if.sv
rtl/mlb_ls_reg_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_ls_stagger.sv
rtl/mlb_ls_cmp.sv
rtl/mlb_ls_seq.sv
dv/formal/ls/mlb_ls_isolate_formal.sv
