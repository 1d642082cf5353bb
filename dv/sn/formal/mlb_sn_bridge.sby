# ============================================================================
# mlb_sn_bridge.sby : bridge order, overflow marker and reset flush
# ============================================================================

[tasks]
prove
overlap
cover
full

[options]
multiclock on
prove: mode prove
prove: depth 4
overlap: mode bmc
overlap: depth 34
cover: mode cover
cover: depth 42
full: mode cover
full: depth 43

[engines]
smtbmc yices

[script]
read_verilog -sv -formal mlb_step_formal.sv
prove: read_slang -G BUS_WIDTH=8 -G RESET_MODE=1 --top mlb_sn_bridge_formal mlb_sn_bus_if.sv mlb_sync.sv mlb_reset_sync.sv mlb_sn_bridge.sv mlb_sn_bridge_formal.sv
cover: read_slang -G BUS_WIDTH=8 -G RESET_MODE=1 --top mlb_sn_bridge_formal mlb_sn_bus_if.sv mlb_sync.sv mlb_reset_sync.sv mlb_sn_bridge.sv mlb_sn_bridge_formal.sv
overlap: read_slang -G BUS_WIDTH=8 -G RESET_MODE=2 --top mlb_sn_bridge_formal mlb_sn_bus_if.sv mlb_sync.sv mlb_reset_sync.sv mlb_sn_bridge.sv mlb_sn_bridge_formal.sv
full: read_slang -G BUS_WIDTH=8 -G RESET_MODE=0 -G FILL_ONLY=1 --top mlb_sn_bridge_formal mlb_sn_bus_if.sv mlb_sync.sv mlb_reset_sync.sv mlb_sn_bridge.sv mlb_sn_bridge_formal.sv
prep -top mlb_sn_bridge_formal
cover: chformal -remove -cover c:cover_full c:cover_overflow
cover: chformal -remove -assert
full: chformal -remove -cover c:cover_* c:cover_full c:cover_overflow %u %d
full: chformal -remove -assert

[files]
rtl/mlb_sn_bus_if.sv
rtl/mlb_sync.sv
rtl/mlb_reset_sync.sv
rtl/mlb_sn_bridge.sv
dv/formal/mlb_step_formal.sv
dv/sn/formal/mlb_sn_bridge_formal.sv
