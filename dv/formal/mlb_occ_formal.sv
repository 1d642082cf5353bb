// ============================================================================
// mlb_occ_formal.sv : capture pulse count proof harness
// ============================================================================

module mlb_occ_formal
  import mlb_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    run,
  input logic                    active,
  input logic                    load,
  input logic                    last_shift,
  input logic                    capture,
  input logic [SETTLE_WIDTH-1:0] settle,
  input logic                    extest_in
);

  localparam int unsigned COUNT_WIDTH = 3;
  localparam int unsigned PAIR_WIDTH = 2;

  localparam logic [COUNT_WIDTH-1:0] COUNT_SATURATED = '1;
  localparam logic [COUNT_WIDTH-1:0] LOW_LIMIT = COUNT_WIDTH'(SETTLE_MAX);
  localparam logic [PAIR_WIDTH-1:0] PAIR_SATURATED = '1;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_occ_if occ_if ();
  mlb_reg_if reg_if ();
  mlb_wrap_if wrap_if ();

  logic core_clk;
  logic core_scan_en;

  assign occ_if.run        = run;
  assign occ_if.active     = active;
  assign occ_if.load       = load;
  assign occ_if.last_shift = last_shift;
  assign occ_if.capture    = capture;
  assign reg_if.settle     = settle;
  assign wrap_if.extest_in = extest_in;
  assign wrap_if.safe      = 1'b0;

  mlb_occ u_occ (
    .clk         (clk),
    .rst_n       (rst_n),
    .occ         (occ_if),
    .regs        (reg_if),
    .wrap        (wrap_if),
    .core_clk    (core_clk),
    .core_scan_en(core_scan_en)
  );

  // The gate enable flop stands for core_clk: a high value in the cycle
  // ending at an edge is a core_clk pulse at that edge.
  logic pulse;
  logic owned;

  assign pulse = u_occ.gate_enable;
  assign owned = !occ_if.free;

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic                    started = 1'b0;
  logic                    reset_seen = 1'b0;
  logic                    busy_q = 1'b0;
  logic [SETTLE_WIDTH-1:0] settle_q = '0;

  always_ff @(posedge clk) begin
    started  <= 1'b1;
    busy_q   <= run || owned;
    settle_q <= settle;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // SE_SETTLE is checked at START and its writes are refused until the
  // controller is idle again, which waits for the clock to run free.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (run || owned) begin
      assume (settle >= SETTLE_WIDTH'(SETTLE_MIN) && settle <= SETTLE_WIDTH'(SETTLE_MAX));
    end
    if (started && busy_q && (run || owned)) begin
      assume (settle == settle_q);
    end
  end

  // ==========================================================================
  // Helper state
  // ==========================================================================
  logic [COUNT_WIDTH-1:0] low_ticks;
  logic [COUNT_WIDTH-1:0] low_cycles;
  logic [ PAIR_WIDTH-1:0] low_pulses;
  logic [COUNT_WIDTH-1:0] pulse_age;
  logic                   launch;
  logic                   launch_q;
  logic                   shift_pulse_q;

  assign launch     = owned && !core_scan_en && pulse && (low_pulses == '0);
  assign low_cycles = core_scan_en ? '0 : low_ticks + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_ticks     <= LOW_LIMIT;
      low_pulses    <= '0;
      pulse_age     <= COUNT_SATURATED;
      launch_q      <= 1'b0;
      shift_pulse_q <= 1'b0;
    end else begin
      launch_q <= launch;

      if (pulse) begin
        shift_pulse_q <= core_scan_en;
      end

      if (core_scan_en) begin
        low_ticks <= '0;
      end else if (low_ticks < LOW_LIMIT) begin
        low_ticks <= low_ticks + 1'b1;
      end

      if (!owned || core_scan_en) begin
        low_pulses <= '0;
      end else if (pulse && low_pulses != PAIR_SATURATED) begin
        low_pulses <= low_pulses + 1'b1;
      end

      if (pulse) begin
        pulse_age <= COUNT_WIDTH'(1);
      end else if (pulse_age != COUNT_SATURATED) begin
        pulse_age <= pulse_age + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (reset_seen) begin
      capture_follows_launch : assert (!launch_q || (pulse && owned && !core_scan_en));

      capture_pair_only :
      assert (!(owned && !core_scan_en && pulse) ||
              low_pulses == '0 || (low_pulses == PAIR_WIDTH'(1) && launch_q));

      settle_before_launch : assert (!launch || low_cycles == settle);

      shift_pulse_spacing :
      assert (!(core_scan_en && pulse) || pulse_age >= COUNT_WIDTH'(SHIFT_PERIOD));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (reset_seen && rst_n) begin
      cover_launch_short : cover (launch_q && settle == SETTLE_WIDTH'(SETTLE_MIN));
      cover_launch_long : cover (launch_q && settle == SETTLE_WIDTH'(SETTLE_MAX));
      cover_shift_pair :
      cover (core_scan_en && pulse && shift_pulse_q && pulse_age == COUNT_WIDTH'(SHIFT_PERIOD));
    end
  end

endmodule
