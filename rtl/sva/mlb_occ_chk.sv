// ============================================================================
// mlb_occ_chk.sv : core clock cadence and capture assertions
// ============================================================================

module mlb_occ_chk
  import mlb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // gate and scan enable flops
  input logic gate_enable,
  input logic core_scan_en,

  // controller state
  input logic                    owned,
  input logic [SETTLE_WIDTH-1:0] count,
  input logic [SETTLE_WIDTH-1:0] settle,
  input logic                    extest_in,

  // sequencer interface
  input logic run,
  input logic active,
  input logic load,
  input logic ready,
  input logic free,
  input logic sample,
  input logic step
);

  // gate_enable sampled at an edge is the core_clk pulse at that edge

  // ==========================================================================
  // Helper state
  // ==========================================================================
  localparam logic [SETTLE_WIDTH-1:0] LOW_SATURATED = '1;

  logic                    gate_q;
  logic                    owned_q;
  logic                    launch;
  logic                    launch_q;
  logic [SETTLE_WIDTH-1:0] low_ticks;
  logic [             1:0] low_pulses;
  logic [             2:0] pulse_age;

  assign launch = gate_enable && !gate_q && !core_scan_en && owned && owned_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_q     <= 1'b1;
      owned_q    <= 1'b0;
      launch_q   <= 1'b0;
      low_ticks  <= LOW_SATURATED;
      low_pulses <= '0;
      pulse_age  <= '1;
    end else begin
      gate_q   <= gate_enable;
      owned_q  <= owned;
      launch_q <= launch;
      if (core_scan_en) begin
        low_ticks <= '0;
      end else if (low_ticks != LOW_SATURATED) begin
        low_ticks <= low_ticks + 1'b1;
      end
      if (!owned || core_scan_en) begin
        low_pulses <= '0;
      end else if (gate_enable && low_pulses != '1) begin
        low_pulses <= low_pulses + 1'b1;
      end
      if (gate_enable) begin
        pulse_age <= 3'd1;
      end else if (pulse_age != '1) begin
        pulse_age <= pulse_age + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Launch and capture
  // ==========================================================================
  capture_follows_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch |=> gate_enable && owned && !core_scan_en);

  capture_pair_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    owned && !core_scan_en && gate_enable |->
      low_pulses == 2'd0 || (low_pulses == 2'd1 && launch_q));

  shift_pulse_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_scan_en && gate_enable |-> pulse_age >= 3'(SHIFT_PERIOD));

  no_third_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) launch ##2 owned |-> !gate_enable);

  settle_before_launch :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> low_ticks == settle - 1'b1);

  no_stray_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    owned && owned_q && !core_scan_en && gate_enable && gate_q |-> launch_q);

  // ==========================================================================
  // Shift cadence
  // ==========================================================================
  first_shift_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      core_scan_en
  ) |-> !gate_enable ##1 !gate_enable ##1 gate_enable);

  quiet_after_shift_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_scan_en && gate_enable |=> !gate_enable);

  quarter_rate_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_scan_en && gate_enable ##2 core_scan_en |-> !gate_enable ##1 !gate_enable ##1 gate_enable);

  scan_enable_only_owned :
  assert property (@(posedge clk) disable iff (!rst_n) core_scan_en |-> owned);

  load_starts_shift :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      core_scan_en
  ) |-> $past(
      ready && load
  ));

  sample_then_step :
  assert property (@(posedge clk) disable iff (!rst_n) sample |-> ##2 step);

  // ==========================================================================
  // Free running and inward EXTEST
  // ==========================================================================
  extest_stops_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
    free && extest_in && !active |=> !gate_enable);

  free_clock_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
    free && (!extest_in || active) && !run |=> gate_enable);

  free_scan_enable_low :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> !core_scan_en);

  load_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> ready);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= SETTLE_WIDTH'(SETTLE_MAX));

endmodule

bind mlb_occ mlb_occ_chk u_mlb_occ_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .gate_enable (gate_enable),
  .core_scan_en(core_scan_en),
  .owned       (state != OCC_FREE),
  .count       (count),
  .settle      (regs.settle),
  .extest_in   (extest_in),
  .run         (occ.run),
  .active      (occ.active),
  .load        (occ.load),
  .ready       (occ.ready),
  .free        (occ.free),
  .sample      (occ.sample),
  .step        (occ.step)
);
