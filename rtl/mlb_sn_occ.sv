// ============================================================================
// mlb_sn_occ.sv : core clock gate, shift and capture pulses
// ============================================================================

module mlb_sn_occ
  import mlb_sn_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
         mlb_sn_cfg_if.occ cfg,
         mlb_sn_occ_if.occ scan,
  output logic             core_clk,
  output logic             core_scan_en
);

  localparam int unsigned PHASE_WIDTH = SETTLE_WIDTH + 1;

  // phase values counted down to the reload
  localparam logic [PHASE_WIDTH-1:0] PHASE_IDLE = PHASE_WIDTH'(0);
  localparam logic [PHASE_WIDTH-1:0] PHASE_RELOAD = PHASE_WIDTH'(1);
  localparam logic [PHASE_WIDTH-1:0] PHASE_SHIFT = PHASE_WIDTH'(2);
  localparam logic [PHASE_WIDTH-1:0] PHASE_LAUNCH = PHASE_WIDTH'(3);
  localparam logic [PHASE_WIDTH-1:0] PHASE_SETTLED = PHASE_WIDTH'(4);

  logic [PHASE_WIDTH-1:0] phase;
  logic [PHASE_WIDTH-1:0] phase_next;
  logic                   pulse_next;
  logic                   window_next;
  logic                   gate_enable;
  logic                   capture_window;

  // ==========================================================================
  // Pulse sequence
  // ==========================================================================
  // phase counts the cycles left to the reload cycle. A capture sequence
  // starts at SETTLE + 4, so it passes the launch and capture phases after
  // SETTLE settle cycles, and a shift alone starts at the shift phase.
  always_comb begin
    phase_next = phase - 1'b1;
    if (phase == PHASE_IDLE) begin
      phase_next = PHASE_IDLE;
      if (scan.shift) begin
        phase_next = scan.capture ? PHASE_WIDTH'(cfg.settle) + PHASE_SETTLED : PHASE_SHIFT;
      end
    end
  end

  assign pulse_next = ((phase == PHASE_IDLE) && scan.shift)
      || ((phase >= PHASE_LAUNCH) && (phase <= PHASE_SETTLED));

  // The window opens after the shift pulse of a capture sequence and closes
  // with the reload. While the core is held, the shift pulse cycle is the
  // only busy cycle with the gate open and the window closed.
  assign window_next = (phase >= PHASE_SHIFT) && (capture_window || !gate_enable);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase          <= PHASE_IDLE;
      gate_enable    <= 1'b0;
      capture_window <= 1'b0;
    end else begin
      phase          <= phase_next;
      gate_enable    <= !cfg.hold || pulse_next;
      capture_window <= window_next;
    end
  end

  assign scan.busy    = (phase != PHASE_IDLE);
  assign scan.reload  = (phase == PHASE_RELOAD);

  // Scan enable follows scan_active combinationally, so that it rises and
  // falls at the same edges as the register file's flop.
  assign core_scan_en = cfg.scan_active && !capture_window;

  // ==========================================================================
  // Core clock gate
  // ==========================================================================
  // The enable flop resets to zero, so the core clock stays stopped in reset.
  mlb_clock_gate u_core_gate (
    .clk_i   (clk),
    .enable_i(gate_enable),
    .clk_o   (core_clk)
  );

endmodule
