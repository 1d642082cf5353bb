// ============================================================================
// mlb_sn_occ_formal.sv : scan pulse timing and spacing proof harness
// ============================================================================

module mlb_sn_occ_formal
  import mlb_sn_pkg::*;
#(
  parameter int unsigned BUS_WIDTH    = 8,
  parameter int unsigned NUM_CHANNELS = 2
) (
  input logic clk,
  input logic rst_n,

  // register file
  input logic                          hold,
  input logic                          scan_enabled,
  input logic                          scan_active,
  input logic                          clear,
  input logic                          mode,
  input logic [      SETTLE_WIDTH-1:0] settle,
  input logic [SLICE_OFFSET_WIDTH-1:0] slice_offset,

  // link, unconstrained
  input logic                          start,
  input logic                          capture,
  input logic                          word_valid,
  input logic                          last,
  input logic [PACKET_WORDS_WIDTH-1:0] word_index,
  input logic [         BUS_WIDTH-1:0] word,

  // core
  input logic [NUM_CHANNELS-1:0] core_scan_out
);

  localparam int unsigned AGE_WIDTH = 4;
  localparam int unsigned SHIFT_SPACING = 4;

  localparam logic [AGE_WIDTH-1:0] AGE_SATURATED = '1;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_sn_scan_if #(.BUS_WIDTH(BUS_WIDTH)) scan_if ();
  mlb_sn_cfg_if #(.CHANNEL_WIDTH(NUM_CHANNELS)) cfg_if ();
  mlb_sn_occ_if occ_if ();

  logic                    core_clk;
  logic                    core_scan_en;
  logic [NUM_CHANNELS-1:0] core_scan_in;

  assign cfg_if.hold         = hold;
  assign cfg_if.scan_enabled = scan_enabled;
  assign cfg_if.scan_active  = scan_active;
  assign cfg_if.clear        = clear;
  assign cfg_if.mode         = mode;
  assign cfg_if.settle       = settle;
  assign cfg_if.slice_offset = slice_offset;
  assign scan_if.start       = start;
  assign scan_if.capture     = capture;
  assign scan_if.word_valid  = word_valid;
  assign scan_if.last        = last;
  assign scan_if.word_index  = word_index;
  assign scan_if.word        = word;

  mlb_sn_scan #(
    .BUS_WIDTH   (BUS_WIDTH),
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_scan (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg_if.scan),
    .link         (scan_if.scan),
    .occ          (occ_if.scan),
    .core_scan_in (core_scan_in),
    .core_scan_out(core_scan_out)
  );

  mlb_sn_occ u_occ (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg_if.occ),
    .scan        (occ_if.occ),
    .core_clk    (core_clk),
    .core_scan_en(core_scan_en)
  );

  // The gate enable flop stands for core_clk: a high value in the cycle
  // ending at an edge is a core_clk pulse at that edge.
  logic pulse;

  assign pulse = u_occ.gate_enable;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The register file keeps SETTLE in range and fixed while the host is
  // enabled, holds the core whenever the host is active, raises scan_active
  // one edge after hold, and moves hold and scan_active only in a cycle
  // after cfg.busy was low. scan_enabled and the link are free.
  logic                    started = 1'b0;
  logic                    reset_seen = 1'b0;
  logic                    live_seen = 1'b0;
  logic                    busy_seen = 1'b0;
  logic                    hold_q = 1'b0;
  logic                    active_q = 1'b0;
  logic [SETTLE_WIDTH-1:0] settle_q = '0;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    live_seen <= rst_n;
    busy_seen <= cfg_if.busy;
    hold_q    <= hold;
    active_q  <= scan_active;
    settle_q  <= settle;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (scan_active) begin
      assume (hold);
      assume (settle >= SETTLE_WIDTH'(SETTLE_MIN) && settle <= SETTLE_WIDTH'(SETTLE_MAX));
    end
    if (started && active_q && scan_active) begin
      assume (settle == settle_q);
    end
    if (started && scan_active && !active_q) begin
      assume (hold_q);
    end
    if (started && busy_seen && live_seen) begin
      assume (hold == hold_q && scan_active == active_q);
    end
  end

  // ==========================================================================
  // Reference pulse schedule
  // ==========================================================================
  // since counts cycles from the last shift request, in cycle L + since.
  logic                 hold_seen;
  logic                 capture_request;
  logic [AGE_WIDTH-1:0] since;
  logic [AGE_WIDTH-1:0] pulse_age;
  logic [AGE_WIDTH-1:0] low_ticks;
  logic [AGE_WIDTH-1:0] settle_request;
  logic                 launch;
  logic                 launch_seen;
  logic                 expected_pulse;
  logic                 expected_window;
  logic [AGE_WIDTH-1:0] expected_reload;

  assign expected_pulse = (since == AGE_WIDTH'(1))
      || (capture_request && (since == settle_request + 2 || since == settle_request + 3));
  assign expected_window = capture_request && since >= AGE_WIDTH'(3) && since <= settle_request + 4;
  assign expected_reload = capture_request ? settle_request + 4 : AGE_WIDTH'(2);
  assign launch = pulse && hold_seen && !core_scan_en && !launch_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_seen       <= 1'b1;
      capture_request <= 1'b0;
      settle_request  <= '0;
      since           <= AGE_SATURATED;
      pulse_age       <= AGE_SATURATED;
      low_ticks       <= '0;
      launch_seen     <= 1'b0;
    end else begin
      hold_seen   <= hold;
      launch_seen <= launch;
      if (occ_if.shift) begin
        since           <= AGE_WIDTH'(1);
        capture_request <= occ_if.capture;
        settle_request  <= AGE_WIDTH'(settle);
      end else if (since != AGE_SATURATED) begin
        since <= since + 1'b1;
      end
      if (pulse) begin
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
  // Properties
  // ==========================================================================
  always_comb begin
    if (reset_seen) begin
      gate_closed_after_reset : assert (live_seen || !pulse);

      no_shift_while_busy : assert (!occ_if.shift || !occ_if.busy);

      held_pulse_requested : assert (!(pulse && hold_seen) || expected_pulse);

      requested_pulse_given : assert (!expected_pulse || pulse);

      shift_pulse_spacing :
      assert (!(pulse && hold_seen && core_scan_en) || pulse_age >= AGE_WIDTH'(SHIFT_SPACING));

      capture_follows_launch : assert (!launch_seen || (pulse && !core_scan_en));

      settle_before_launch : assert (!launch || low_ticks == settle_request - 1'b1);

      scan_enable_window : assert (core_scan_en == (scan_active && !expected_window));

      reload_after_pulses : assert (occ_if.reload == (since == expected_reload));

      no_slice_word_in_load : assert (!u_scan.tails_load || !u_scan.word_take);
    end
    if (reset_seen && live_seen) begin
      free_clock_runs : assert (hold_seen || pulse);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (reset_seen && rst_n) begin
      cover_launch_short : cover (launch_seen && settle == SETTLE_WIDTH'(SETTLE_MIN));
      cover_launch_long : cover (launch_seen && settle == SETTLE_WIDTH'(SETTLE_MAX));
      cover_tight_shifts :
      cover (pulse && hold_seen && core_scan_en && pulse_age == AGE_WIDTH'(SHIFT_SPACING));
      cover_overrun : cover (cfg_if.overrun_event);
    end
  end

endmodule
