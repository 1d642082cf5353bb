# ============================================================================
# mlb_ls_stagger.sby : checker delay line at DELAY 1 to 3
# ============================================================================

[tasks]
prove_d1 prove d1
prove_d2 prove d2
prove_d3 prove d3
cover_d2 cover d2

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d1: read_slang -G DELAY=1 --top mlb_ls_stagger_formal mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_stagger.sv mlb_ls_stagger_formal.sv
d2: read_slang -G DELAY=2 --top mlb_ls_stagger_formal mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_stagger.sv mlb_ls_stagger_formal.sv
d3: read_slang -G DELAY=3 --top mlb_ls_stagger_formal mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_stagger.sv mlb_ls_stagger_formal.sv
prep -top mlb_ls_stagger_formal

[files]
rtl/mlb_ls_line_if.sv
rtl/mlb_ls_out_if.sv
rtl/mlb_ls_stagger.sv
dv/formal/ls/mlb_ls_stagger_formal.sv
