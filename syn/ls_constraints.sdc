# =============================================================================
# ls_constraints.sdc : mlb_ls_top clocks and port delays
# =============================================================================

current_design mlb_ls_top

# =============================================================================
# Clocks (ps)
# =============================================================================
set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

# The core clocks are clk through the ICGs in mlb_ls_occ
create_generated_clock -name main_clk -source [get_ports clk] -divide_by 1 \
  [get_ports main_clk]
create_generated_clock -name checker_clk -source [get_ports clk] -divide_by 1 \
  [get_ports checker_clk]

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
# The SoC's ports are timed on clk and the cores' outputs on their own
# gated copies of it. main_in follows soc_in and soc_out follows
# main_out through wires and one multiplexer, so those feedthroughs get the
# 40 % of the cycle that the two 30 % budgets leave.
set in_max  [expr 0.30 * $clk_period]
set in_min  [expr 0.02 * $clk_period]
set out_max [expr 0.30 * $clk_period]
set out_min [expr 0.01 * $clk_period]

# Without chains the scan ports are one bit wide and the netlist writes them
# as scalars, so they are matched by a bare wildcard instead of [*].
set clk_inputs [get_ports {rst_n psel penable pwrite paddr[*] pwdata[*] \
  pstrb[*] pprot[*] soc_in[*] recovery_ack}]
set main_inputs [get_ports {main_out[*] main_quiesce_ack main_scan_out*}]
set checker_inputs [get_ports {checker_out[*] checker_quiesce_ack \
  checker_scan_out*}]
set clk_outputs [get_ports {prdata[*] pready pslverr irq soc_out[*] \
  recovery_req fault_event alarm_p alarm_n main_rst_n main_in[*] \
  main_quiesce_req main_scan_en main_scan_in* checker_rst_n checker_in[*] \
  checker_quiesce_req checker_scan_en checker_scan_in*}]

set_input_delay  -clock clk -max $in_max  $clk_inputs
set_input_delay  -clock clk -min $in_min  $clk_inputs
set_output_delay -clock clk -max $out_max $clk_outputs
set_output_delay -clock clk -min $out_min $clk_outputs

# -----------------------------------------------------------------------------
# Core outputs
# -----------------------------------------------------------------------------
# A core's outputs are launched by its own flops on main_clk or checker_clk,
# so they are timed from that clock with the same budgets. In layout the
# launch then carries the latency through the subsystem's clock tree and
# clock gate to the clock port, which the clk reference left out. Timed
# from clk at the port, they failed hold at both corners by about the
# insertion delay of the capturing flops.
set_input_delay  -clock main_clk    -max $in_max $main_inputs
set_input_delay  -clock main_clk    -min $in_min $main_inputs
set_input_delay  -clock checker_clk -max $in_max $checker_inputs
set_input_delay  -clock checker_clk -min $in_min $checker_inputs
