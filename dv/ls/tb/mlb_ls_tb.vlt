// ============================================================================
// mlb_ls_tb.vlt : Verilator settings of the lockstep testbench
// ============================================================================
`verilator_config

// the self-test fault case holds the compare vector and suspends the
// compare checker through VPI
forceable -module "mlb_ls_cmp" -var "group_diff"
forceable -module "mlb_ls_cmp_chk" -var "suspended"
forceable -module "mlb_ls_regs_chk" -var "suspended"
