// ============================================================================
// mlb.f : file list, every build
// ============================================================================
rtl/mlb_pkg.sv
rtl/mlb_taps_pkg.sv
rtl/mlb_wrap_if.sv
rtl/mlb_racc_if.sv
rtl/mlb_dp_if.sv
rtl/mlb_edt_if.sv
rtl/mlb_reg_if.sv
rtl/mlb_occ_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_sync.sv
rtl/mlb_reset_sync.sv
rtl/mlb_wsp.sv
rtl/mlb_wbr_cell.sv
rtl/mlb_wbr.sv
rtl/mlb_prpg.sv
rtl/mlb_cmp.sv
rtl/mlb_occ.sv
rtl/mlb_sig_ring.sv
rtl/mlb_seq.sv
rtl/mlb_regs_racc.sv
rtl/mlb_regs.sv
rtl/mlb_edt.sv
rtl/mlb_top.sv
