// ============================================================================
// mlb_ls_sva.f : lockstep subsystem bound checkers
// ============================================================================
rtl/sva/mlb_ls_stagger_chk.sv
rtl/sva/mlb_ls_cmp_chk.sv
rtl/sva/mlb_ls_occ_chk.sv
rtl/sva/mlb_ls_scan_chk.sv
rtl/sva/mlb_ls_store_chk.sv
rtl/sva/mlb_ls_seq_chk.sv
rtl/sva/mlb_ls_regs_chk.sv
rtl/sva/mlb_ls_ckpt_chk.sv
