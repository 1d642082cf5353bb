# ============================================================================
# mlb_ls_ckpt.sby : checkpoint pulse count and time with the sequencer
# ============================================================================

[tasks]
prove_d2_n8_l2 prove d2_n8_l2
prove_d1_n16_l2 prove d1_n16_l2
prove_d3_n8_l2 prove d3_n8_l2
cover_d2_n8_l2 cover d2_n8_l2

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 160

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d2_n8_l2: read_slang -G DELAY=2 -G NUM_CHAINS=8 -G CHAIN_LENGTH=2 -G SE_SETTLE=4 --top mlb_ls_ckpt_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_cmp_if.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_ls_reg_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_stagger.sv mlb_ls_seq.sv mlb_ls_occ.sv mlb_ls_scan.sv mlb_ls_store.sv mlb_ls_ckpt_formal.sv
d1_n16_l2: read_slang -G DELAY=1 -G NUM_CHAINS=16 -G CHAIN_LENGTH=2 -G SE_SETTLE=1 --top mlb_ls_ckpt_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_cmp_if.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_ls_reg_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_stagger.sv mlb_ls_seq.sv mlb_ls_occ.sv mlb_ls_scan.sv mlb_ls_store.sv mlb_ls_ckpt_formal.sv
d3_n8_l2: read_slang -G DELAY=3 -G NUM_CHAINS=8 -G CHAIN_LENGTH=2 -G SE_SETTLE=2 --top mlb_ls_ckpt_formal mlb_ls_pkg.sv mlb_ls_line_if.sv mlb_ls_out_if.sv mlb_ls_cmp_if.sv mlb_ls_shift_if.sv mlb_ls_store_if.sv mlb_ls_reg_if.sv mlb_clock_gate.sv mlb_ram_sp.sv mlb_ls_stagger.sv mlb_ls_seq.sv mlb_ls_occ.sv mlb_ls_scan.sv mlb_ls_store.sv mlb_ls_ckpt_formal.sv
prep -top mlb_ls_ckpt_formal

[files]
rtl/mlb_ls_pkg.sv
rtl/mlb_ls_line_if.sv
rtl/mlb_ls_out_if.sv
rtl/mlb_ls_cmp_if.sv
rtl/mlb_ls_shift_if.sv
rtl/mlb_ls_store_if.sv
rtl/mlb_ls_reg_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_ram_sp.sv
rtl/mlb_ls_stagger.sv
rtl/mlb_ls_seq.sv
rtl/mlb_ls_occ.sv
rtl/mlb_ls_scan.sv
rtl/mlb_ls_store.sv
dv/formal/ls/mlb_ls_ckpt_formal.sv
