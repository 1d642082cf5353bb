// ============================================================================
// mlb_sn_sva.f : scan network node bound checkers
// ============================================================================
rtl/sva/mlb_sn_bridge_chk.sv
rtl/sva/mlb_sn_link_chk.sv
rtl/sva/mlb_sn_regs_chk.sv
rtl/sva/mlb_sn_scan_chk.sv
rtl/sva/mlb_sn_occ_chk.sv
rtl/sva/mlb_mbist_seq_chk.sv
rtl/sva/mlb_mbist_collar_chk.sv
rtl/sva/mlb_mbist_bira_chk.sv
rtl/sva/mlb_mbist_repair_chk.sv
