// ============================================================================
// mlb_ls.f : lockstep subsystem file list, every build
// ============================================================================
rtl/mlb_ls_pkg.sv
rtl/mlb_ls_line_if.sv
rtl/mlb_ls_out_if.sv
rtl/mlb_ls_cmp_if.sv
rtl/mlb_ls_shift_if.sv
rtl/mlb_ls_store_if.sv
rtl/mlb_ls_reg_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_reset_sync.sv
rtl/mlb_ram_sp.sv
rtl/mlb_ls_stagger.sv
rtl/mlb_ls_cmp.sv
rtl/mlb_ls_occ.sv
rtl/mlb_ls_scan.sv
rtl/mlb_ls_store.sv
rtl/mlb_ls_seq.sv
rtl/mlb_ls_regs.sv
rtl/mlb_ls_top.sv
