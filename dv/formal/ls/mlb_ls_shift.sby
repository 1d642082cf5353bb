# ============================================================================
# mlb_ls_shift.sby : shift pulses, store words and pad of one shift run
# ============================================================================

[tasks]
prove_n1_l2 prove n1_l2
prove_n8_l5 prove n8_l5
prove_n16_l2 prove n16_l2
prove_n64_l2 prove n64_l2
cover_n8_l2 cover n8_l2

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 96

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n1_l2: read_slang -G NUM_CHAINS=1 -G CHAIN_LENGTH=2 -G SE_SETTLE=1 --top mlb_ls_shift_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_occ.sv mlb_ls_scan.sv mlb_ls_store.sv mlb_ls_shift_formal.sv
n8_l2: read_slang -G NUM_CHAINS=8 -G CHAIN_LENGTH=2 -G SE_SETTLE=4 --top mlb_ls_shift_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_occ.sv mlb_ls_scan.sv mlb_ls_store.sv mlb_ls_shift_formal.sv
n8_l5: read_slang -G NUM_CHAINS=8 -G CHAIN_LENGTH=5 -G SE_SETTLE=2 --top mlb_ls_shift_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_occ.sv mlb_ls_scan.sv mlb_ls_store.sv mlb_ls_shift_formal.sv
n16_l2: read_slang -G NUM_CHAINS=16 -G CHAIN_LENGTH=2 -G SE_SETTLE=3 --top mlb_ls_shift_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_occ.sv mlb_ls_scan.sv mlb_ls_store.sv mlb_ls_shift_formal.sv
n64_l2: read_slang -G NUM_CHAINS=64 -G CHAIN_LENGTH=2 -G SE_SETTLE=1 --top mlb_ls_shift_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_occ.sv mlb_ls_scan.sv mlb_ls_store.sv mlb_ls_shift_formal.sv
prep -top mlb_ls_shift_formal

[files]
rtl/mlb_ls_pkg.sv
rtl/mlb_ls_line_if.sv
rtl/mlb_ls_shift_if.sv
rtl/mlb_ls_store_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_ram_sp.sv
rtl/mlb_ls_occ.sv
rtl/mlb_ls_scan.sv
rtl/mlb_ls_store.sv
dv/formal/ls/mlb_ls_shift_formal.sv
