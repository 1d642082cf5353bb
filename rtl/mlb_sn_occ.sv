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

  typedef enum logic [2:0] {
    OCC_IDLE,
    OCC_SHIFT,
    OCC_SHIFT_CAPTURE,
    OCC_SETTLE,
    OCC_LAUNCH,
    OCC_CAPTURE,
    OCC_RELOAD
  } occ_state_e;

  occ_state_e                    state;
  occ_state_e                    state_next;
  logic       [SETTLE_WIDTH-1:0] count;
  logic       [SETTLE_WIDTH-1:0] count_next;
  logic                          pulse_next;
  logic                          gate_enable;
  logic                          capture_window;

  // ==========================================================================
  // Pulse sequence
  // ==========================================================================
  // count holds the settle cycles left before the launch pulse, counted
  // down to one
  always_comb begin
    state_next = state;
    count_next = count;
    pulse_next = 1'b0;

    unique case (state)
      OCC_IDLE: begin
        if (scan.shift) begin
          state_next = scan.capture ? OCC_SHIFT_CAPTURE : OCC_SHIFT;
          pulse_next = 1'b1;
        end
      end

      OCC_SHIFT: begin
        state_next = OCC_RELOAD;
      end

      OCC_SHIFT_CAPTURE: begin
        state_next = OCC_SETTLE;
        count_next = cfg.settle;
      end

      OCC_SETTLE: begin
        if (count == SETTLE_WIDTH'(1)) begin
          state_next = OCC_LAUNCH;
          pulse_next = 1'b1;
        end else begin
          count_next = count - 1'b1;
        end
      end

      // the capture pulse is committed with the launch pulse
      OCC_LAUNCH: begin
        state_next = OCC_CAPTURE;
        pulse_next = 1'b1;
      end

      OCC_CAPTURE: begin
        state_next = OCC_RELOAD;
      end

      OCC_RELOAD: begin
        state_next = OCC_IDLE;
      end

      default: begin
        state_next = OCC_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= OCC_IDLE;
      count          <= '0;
      gate_enable    <= 1'b0;
      capture_window <= 1'b0;
    end else begin
      state          <= state_next;
      count          <= count_next;
      gate_enable    <= !cfg.hold || pulse_next;
      capture_window <= (state == OCC_SETTLE) || (state == OCC_LAUNCH) || (state == OCC_CAPTURE);
    end
  end

  assign scan.busy    = (state != OCC_IDLE);
  assign scan.reload  = (state == OCC_RELOAD);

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
