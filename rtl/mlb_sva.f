// ============================================================================
// mlb_sva.f : file list, bound checkers, every build
// ============================================================================
rtl/sva/mlb_edt_chk.sv
rtl/sva/mlb_occ_chk.sv
rtl/sva/mlb_regs_chk.sv
rtl/sva/mlb_seq_chk.sv
rtl/sva/mlb_wbr_chk.sv
rtl/sva/mlb_wsp_chk.sv
