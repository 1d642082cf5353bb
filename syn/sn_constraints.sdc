# =============================================================================
# sn_constraints.sdc : mlb_sn_top clocks and port delays
# =============================================================================

current_design mlb_sn_top

# =============================================================================
# Clocks (ps)
# =============================================================================
set clk_period   3125
set sn_in_period 1250

create_clock -name clk       -period $clk_period   [get_ports clk]
create_clock -name sn_in_clk -period $sn_in_period [get_ports sn_in_clk]

# core_clk is clk through the ICG in mlb_sn_occ and stays in the clk domain
create_generated_clock -name core_clk -source [get_ports clk] -divide_by 1 \
  [get_ports core_clk]

# sn_in_clk runs at its datasheet maximum of 800 MHz. It is defined in every
# build so that sn_in_rst_n always carries a delay, and has sinks only with
# IN_ASYNC = 1, where every crossing passes mlb_sync, mlb_reset_sync or the
# Gray-coded FIFO pointers.
set_clock_groups -asynchronous -group {clk core_clk} -group {sn_in_clk}

# The bus inputs belong to sn_in_clk only behind the bridge. The flow config
# sets SN_IN_ASYNC from the IN_ASYNC top-level parameter.
set async_input [expr {[info exists ::env(SN_IN_ASYNC)] && $::env(SN_IN_ASYNC)}]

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
set clk_in_max    [expr 0.30 * $clk_period]
set clk_in_min    [expr 0.02 * $clk_period]
set clk_out_max   [expr 0.30 * $clk_period]
set clk_out_min   [expr 0.01 * $clk_period]

set bridge_in_max [expr 0.30 * $sn_in_period]
set bridge_in_min [expr 0.02 * $sn_in_period]

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set bus_inputs [get_ports {sn_in_valid sn_in_sop sn_in_data[*]}]
set clk_inputs [get_ports {rst_n node_id[*] quiesce_ack core_reset_ack \
  core_scan_out[*] func_mem_en[*] func_mem_we[*] func_mem_addr[*] \
  func_mem_wdata[*] repair_shift repair_si repair_update repair_wait}]
set mem_inputs [get_ports {mem_rdata[*]}]
set clk_outputs [get_ports {sn_out_valid sn_out_sop sn_out_data[*] \
  quiesce_req core_reset_req core_scan_en core_scan_in[*] scan_mode \
  func_mem_rdata[*] mem_en[*] mem_we[*] mem_addr[*] mem_wdata[*] \
  mem_row_en[*] mem_row_addr[*] mem_col_en[*] mem_col_idx[*] repair_so \
  mbist_active mbist_pass mbist_fail}]
set sn_in_inputs [get_ports {sn_in_rst_n}]

if {$async_input} {
  set sn_in_inputs [concat $sn_in_inputs $bus_inputs]
} else {
  set clk_inputs [concat $clk_inputs $bus_inputs]
}

# -----------------------------------------------------------------------------
# clk domain
# -----------------------------------------------------------------------------
set_input_delay  -clock clk -max $clk_in_max  $clk_inputs
set_input_delay  -clock clk -min $clk_in_min  $clk_inputs
set_output_delay -clock clk -max $clk_out_max $clk_outputs
set_output_delay -clock clk -min $clk_out_min $clk_outputs

# -----------------------------------------------------------------------------
# Memory read data
# -----------------------------------------------------------------------------
# mem_rdata is launched by a memory on clk, so both bounds are the rd_out
# clock-to-output of the ASAP7 fakeram7 macros, 218 ps for every size, slew
# and load. Their Liberty model has one typical corner, which the flow also
# uses at WC and BC, so the same figure holds at both corners.
set mem_clk_to_out 218.0

set_input_delay  -clock clk -max $mem_clk_to_out $mem_inputs
set_input_delay  -clock clk -min $mem_clk_to_out $mem_inputs

# -----------------------------------------------------------------------------
# sn_in_clk domain
# -----------------------------------------------------------------------------
set_input_delay -clock sn_in_clk -max $bridge_in_max $sn_in_inputs
set_input_delay -clock sn_in_clk -min $bridge_in_min $sn_in_inputs
