// ============================================================================
// mlb_sn.f : scan network node file list, every build
// ============================================================================
rtl/mlb_sn_pkg.sv
rtl/mlb_sn_bus_if.sv
rtl/mlb_sn_ctl_if.sv
rtl/mlb_sn_scan_if.sv
rtl/mlb_sn_cfg_if.sv
rtl/mlb_sn_occ_if.sv
rtl/mlb_mbist_if.sv
rtl/mlb_mbist_mem_if.sv
rtl/mlb_mbist_ra_if.sv
rtl/mlb_mbist_repair_if.sv
rtl/mlb_clock_gate.sv
rtl/mlb_sync.sv
rtl/mlb_reset_sync.sv
rtl/mlb_sn_bridge.sv
rtl/mlb_sn_link.sv
rtl/mlb_sn_regs.sv
rtl/mlb_sn_scan.sv
rtl/mlb_sn_occ.sv
rtl/mlb_mbist_seq.sv
rtl/mlb_mbist_collar.sv
rtl/mlb_mbist_bira.sv
rtl/mlb_mbist_repair.sv
rtl/mlb_sn_top.sv
