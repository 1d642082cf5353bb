# ============================================================================
# mlb_ls_store.sby : current bank never written, bank and CRC on commit only
# ============================================================================

[tasks]
prove_n1_l2 prove n1_l2
prove_n8_l5 prove n8_l5
prove_n8_l16 prove n8_l16
cover_n8_l5 cover n8_l5

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n1_l2: read_slang -G NUM_CHAINS=1 -G CHAIN_LENGTH=2 --top mlb_ls_store_formal mlb_ls_pkg.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_store.sv mlb_ls_store_formal.sv
n8_l5: read_slang -G NUM_CHAINS=8 -G CHAIN_LENGTH=5 --top mlb_ls_store_formal mlb_ls_pkg.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_store.sv mlb_ls_store_formal.sv
n8_l16: read_slang -G NUM_CHAINS=8 -G CHAIN_LENGTH=16 --top mlb_ls_store_formal mlb_ls_pkg.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_store.sv mlb_ls_store_formal.sv
prep -top mlb_ls_store_formal

[files]
rtl/mlb_ls_pkg.sv
rtl/mlb_ls_shift_if.sv
rtl/mlb_ls_store_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_ram_sp.sv
rtl/mlb_ls_store.sv
dv/formal/ls/mlb_ls_store_formal.sv
