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
# IN_ASYNC = 1.

# The bus inputs belong to sn_in_clk only behind the bridge. The flow config
# sets SN_IN_ASYNC from the IN_ASYNC top-level parameter.
set async_input [expr {[info exists ::env(SN_IN_ASYNC)] && $::env(SN_IN_ASYNC)}]

# =============================================================================
# Bridge clock crossings
# =============================================================================
# The clocks are not put in asynchronous groups, because OpenSTA lets
# set_clock_groups override set_max_delay and would drop the bounds below. A
# crossing not named here is timed as a synchronous path and shows up in the
# reports.
if {$async_input} {
  set faster_period [expr {min($clk_period, $sn_in_period)}]

  set write_pointer_sync [get_pins {g_bridge.u_bridge?u_write_pointer_sync?meta*/D}]
  set read_pointer_sync  [get_pins {g_bridge.u_bridge?u_read_pointer_sync?meta*/D}]
  set read_entry         [get_pins {g_bridge.u_bridge?out_entry*/D}]
  set handshake_sync     [get_pins {g_bridge.u_bridge?u_handshake_sync?meta*/D}]
  set hold_sync          [get_pins {g_bridge.u_bridge?u_hold_sync?meta*/D}]

  # Gray pointers and FIFO read
  # The Gray code holds only if all pointer bits reach the first synchronizer
  # stage within one period of the faster clock, so that a sample is never
  # more than one step from a pointer value. out_entry loads a word no
  # earlier than the second clk edge after the first stage takes the pointer
  # that names it, so the same bound keeps the word settled. Hold has no
  # meaning between the two clocks.
  set_max_delay $faster_period -ignore_clock_latency \
    -from [get_clocks sn_in_clk] -to [concat $write_pointer_sync $read_entry]
  set_max_delay $faster_period -ignore_clock_latency \
    -from [get_clocks clk] -to $read_pointer_sync
  set_false_path -hold -from [get_clocks sn_in_clk] -to [concat $write_pointer_sync $read_entry]
  set_false_path -hold -from [get_clocks clk] -to $read_pointer_sync

  # Handshake levels
  # Each level passes its own two-flop mlb_sync and is held until the other
  # side answers, so its delay is free. The reset synchronizers take ports
  # timed on their own clock and need no exception.
  set_false_path -from [get_clocks sn_in_clk] -to $handshake_sync
  set_false_path -from [get_clocks clk] -to $hold_sync
}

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
