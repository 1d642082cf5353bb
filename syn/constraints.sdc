# =============================================================================
# constraints.sdc : mlb_top clocks and port delays
# =============================================================================

current_design mlb_top

# =============================================================================
# Clocks (ps)
# =============================================================================
set clk_period  3125
set wrck_period 20000

create_clock -name clk  -period $clk_period  [get_ports clk]
create_clock -name WRCK -period $wrck_period [get_ports WRCK]

# core_clk is clk through the ICG in mlb_occ and stays in the clk domain
create_generated_clock -name core_clk -source [get_ports clk] -divide_by 1 \
  [get_ports core_clk]

# WRCK is asynchronous, and every crossing passes mlb_sync or the access handshake
set_clock_groups -asynchronous -group {clk core_clk} -group {WRCK}

# =============================================================================
# Port environment and electrical limits
# =============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 2.0 [all_outputs]

# The ASAP7 libraries give slew and capacitance limits but no fanout limit.
# This one holds for clock and signal nets alike, and layout buffers to it.
set_max_fanout 32 [current_design]

# =============================================================================
# Port budgets
# =============================================================================
set clk_in_max   [expr 0.30 * $clk_period]
set clk_in_min   [expr 0.02 * $clk_period]
set clk_out_max  [expr 0.30 * $clk_period]
set clk_out_min  [expr 0.01 * $clk_period]

set wrck_in_max  [expr 0.30 * $wrck_period]
set wrck_in_min  [expr 0.02 * $wrck_period]
set wrck_out_max [expr 0.30 * $wrck_period]
set wrck_out_min [expr 0.01 * $wrck_period]

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set clk_inputs [get_ports {rst_n PSEL PENABLE PWRITE PADDR[*] PWDATA[*] \
  PSTRB[*] PPROT[*] quiesce_ack core_reset_ack core_scan_out[*]}]
set clk_outputs [get_ports {PREADY PRDATA[*] PSLVERR irq quiesce_req \
  core_reset_req core_scan_en core_scan_in[*] lbist_pass lbist_fail}]

set wrck_inputs  [get_ports {WRSTN SelectWIR ShiftWR CaptureWR UpdateWR WSI}]
set wrck_outputs [get_ports {WSO}]

# The parallel port serves the boundary register on WRCK and the tester
# channels on clk. The functional I/O passes the boundary cells in the clk
# domain and is captured and updated on WRCK.
set dual_inputs  [get_ports {WPI[*] soc_func_in[*] core_func_out[*]}]
set dual_outputs [get_ports {WPO[*] core_func_in[*] soc_func_out[*]}]

# -----------------------------------------------------------------------------
# clk domain
# -----------------------------------------------------------------------------
set_input_delay  -clock clk -max $clk_in_max  $clk_inputs
set_input_delay  -clock clk -min $clk_in_min  $clk_inputs
set_output_delay -clock clk -max $clk_out_max $clk_outputs
set_output_delay -clock clk -min $clk_out_min $clk_outputs

set_input_delay  -clock clk -max $clk_in_max  $dual_inputs
set_input_delay  -clock clk -min $clk_in_min  $dual_inputs
set_output_delay -clock clk -max $clk_out_max $dual_outputs
set_output_delay -clock clk -min $clk_out_min $dual_outputs

# -----------------------------------------------------------------------------
# WRCK domain
# -----------------------------------------------------------------------------
set_input_delay  -clock WRCK -max $wrck_in_max  $wrck_inputs
set_input_delay  -clock WRCK -min $wrck_in_min  $wrck_inputs
set_output_delay -clock WRCK -max $wrck_out_max $wrck_outputs
set_output_delay -clock WRCK -min $wrck_out_min $wrck_outputs

set_input_delay  -clock WRCK -max $wrck_in_max  -add_delay $dual_inputs
set_input_delay  -clock WRCK -min $wrck_in_min  -add_delay $dual_inputs
set_output_delay -clock WRCK -max $wrck_out_max -add_delay $dual_outputs
set_output_delay -clock WRCK -min $wrck_out_min -add_delay $dual_outputs
