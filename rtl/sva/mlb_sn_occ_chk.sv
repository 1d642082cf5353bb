// ============================================================================
// mlb_sn_occ_chk.sv : core clock pulse and scan enable assertions
// ============================================================================

module mlb_sn_occ_chk
  import mlb_sn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // gate enable flop and scan enable
  input logic gate_enable,
  input logic core_scan_en,

  // register file
  input logic                    hold,
  input logic                    scan_active,
  input logic [SETTLE_WIDTH-1:0] settle,

  // scan host
  input logic shift,
  input logic capture,
  input logic reload,
  input logic busy
);

  // gate_enable high in a cycle is the core_clk pulse at the edge ending it

  // ==========================================================================
  // Arming
  // ==========================================================================
  // The checker arms after two reset edges in a row, from declared zeros.
  // In simulation the synchronized reset and every flop start from random
  // values, and a spurious first edge can reach some flops only.
  logic reset_held = 1'b0;
  logic armed = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held) begin
      armed <= 1'b1;
    end
  end

  assign checking = rst_n && armed;

  // ==========================================================================
  // Reference pulse schedule
  // ==========================================================================
  localparam int unsigned AGE_WIDTH = 4;
  localparam int unsigned SHIFT_SPACING = 4;

  localparam logic [AGE_WIDTH-1:0] AGE_SATURATED = '1;

  logic                 hold_seen;
  logic                 launch;
  logic                 launch_seen;
  logic [AGE_WIDTH-1:0] since;
  logic [AGE_WIDTH-1:0] pulse_age;
  logic [AGE_WIDTH-1:0] low_ticks;
  logic [AGE_WIDTH-1:0] settle_request;
  logic                 capture_request;
  logic                 expected_pulse;
  logic                 expected_window;
  logic [AGE_WIDTH-1:0] expected_reload;

  assign expected_pulse = (since == AGE_WIDTH'(1))
      || (capture_request && (since == settle_request + 2 || since == settle_request + 3));
  assign expected_window = capture_request && since >= AGE_WIDTH'(3) && since <= settle_request + 4;
  assign expected_reload = capture_request ? settle_request + 4 : AGE_WIDTH'(2);
  assign launch = gate_enable && hold_seen && !core_scan_en && !launch_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_seen       <= 1'b1;
      launch_seen     <= 1'b0;
      since           <= AGE_SATURATED;
      pulse_age       <= AGE_SATURATED;
      low_ticks       <= '0;
      capture_request <= 1'b0;
      settle_request  <= '0;
    end else begin
      hold_seen   <= hold;
      launch_seen <= launch;
      if (shift && !busy) begin
        since           <= AGE_WIDTH'(1);
        capture_request <= capture;
        settle_request  <= AGE_WIDTH'(settle);
      end else if (since != AGE_SATURATED) begin
        since <= since + 1'b1;
      end
      if (gate_enable) begin
        pulse_age <= AGE_WIDTH'(1);
      end else if (pulse_age != AGE_SATURATED) begin
        pulse_age <= pulse_age + 1'b1;
      end
      if (core_scan_en) begin
        low_ticks <= '0;
      end else if (low_ticks != AGE_SATURATED) begin
        low_ticks <= low_ticks + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Gate in reset and free running
  // ==========================================================================
  gate_closed_after_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !gate_enable);

  free_clock_runs :
  assert property (@(posedge clk) disable iff (!checking) !hold |=> gate_enable);

  // ==========================================================================
  // Pulses while the core is held
  // ==========================================================================
  held_pulse_requested :
  assert property (@(posedge clk) disable iff (!checking) gate_enable && hold_seen |-> expected_pulse);

  requested_pulse_given :
  assert property (@(posedge clk) disable iff (!checking) expected_pulse |-> gate_enable);

  shift_pulse_spacing :
  assert property (@(posedge clk) disable iff (!checking)
    gate_enable && hold_seen && core_scan_en |-> pulse_age >= AGE_WIDTH'(SHIFT_SPACING));

  capture_follows_launch :
  assert property (@(posedge clk) disable iff (!checking) launch |=> gate_enable && !core_scan_en);

  settle_before_launch :
  assert property (@(posedge clk) disable iff (!checking) launch |-> low_ticks == settle_request - 1'b1);

  no_third_pulse :
  assert property (@(posedge clk) disable iff (!checking)
    launch ##1 gate_enable |=> !gate_enable && !core_scan_en);

  // ==========================================================================
  // Scan enable, reload and busy
  // ==========================================================================
  scan_enable_window :
  assert property (@(posedge clk) disable iff (!checking)
    core_scan_en == (scan_active && !expected_window));

  reload_after_pulses :
  assert property (@(posedge clk) disable iff (!checking) reload == (since == expected_reload));

  busy_until_reload :
  assert property (@(posedge clk) disable iff (!checking) busy == (since <= expected_reload));

  no_shift_while_busy :
  assert property (@(posedge clk) disable iff (!checking) shift |-> !busy);

  settle_in_range :
  assert property (@(posedge clk) disable iff (!checking)
    busy |-> settle >= SETTLE_WIDTH'(SETTLE_MIN) && settle <= SETTLE_WIDTH'(SETTLE_MAX));

endmodule

bind mlb_sn_occ mlb_sn_occ_chk u_mlb_sn_occ_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .gate_enable (gate_enable),
  .core_scan_en(core_scan_en),
  .hold        (cfg.hold),
  .scan_active (cfg.scan_active),
  .settle      (cfg.settle),
  .shift       (scan.shift),
  .capture     (scan.capture),
  .reload      (scan.reload),
  .busy        (scan.busy)
);
