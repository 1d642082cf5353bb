# ============================================================================
# mlb_sn_occ.sby : scan pulse timing, capture pair and shift spacing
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
read_slang --top mlb_sn_occ_formal mlb_sn_pkg.sv mlb_sn_scan_if.sv mlb_sn_cfg_if.sv mlb_sn_occ_if.sv mlb_clock_gate.sv mlb_sn_scan.sv mlb_sn_occ.sv mlb_sn_occ_formal.sv
prep -top mlb_sn_occ_formal

[files]
rtl/mlb_sn_pkg.sv
rtl/mlb_sn_scan_if.sv
rtl/mlb_sn_cfg_if.sv
rtl/mlb_sn_occ_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_sn_scan.sv
rtl/mlb_sn_occ.sv
dv/sn/formal/mlb_sn_occ_formal.sv
