# ============================================================================
# mlb_sn_link.sby : link framing, order and commit of complete packets
# ============================================================================

[tasks]
prove_w8 prove w8
prove_w16 prove w16
cover_w8 cover w8
cover_w16 cover w16

[options]
multiclock on
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -sv -formal mlb_step_formal.sv
w8: read_slang -G BUS_WIDTH=8 --top mlb_sn_link_formal mlb_sn_pkg.sv mlb_sn_bus_if.sv mlb_sn_ctl_if.sv mlb_sn_scan_if.sv mlb_clock_gate.sv mlb_sn_link.sv mlb_sn_link_formal.sv
w16: read_slang -G BUS_WIDTH=16 --top mlb_sn_link_formal mlb_sn_pkg.sv mlb_sn_bus_if.sv mlb_sn_ctl_if.sv mlb_sn_scan_if.sv mlb_clock_gate.sv mlb_sn_link.sv mlb_sn_link_formal.sv
prep -top mlb_sn_link_formal

[files]
rtl/mlb_sn_pkg.sv
rtl/mlb_sn_bus_if.sv
rtl/mlb_sn_ctl_if.sv
rtl/mlb_sn_scan_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_sn_link.sv
dv/formal/mlb_step_formal.sv
dv/sn/formal/mlb_sn_link_formal.sv
