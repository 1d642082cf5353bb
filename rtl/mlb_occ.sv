// ============================================================================
// mlb_occ.sv : core clock gate, shift cadence and capture pulses
// ============================================================================

module mlb_occ
  import mlb_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,
         mlb_occ_if.occ  occ,
         mlb_reg_if.occ  regs,
         mlb_wrap_if.mon wrap,
  output logic           core_clk,
  output logic           core_scan_en
);

  localparam int unsigned PHASE_WIDTH = 2;

  localparam logic [PHASE_WIDTH-1:0] PHASE_PULSE = 2'd1;
  localparam logic [PHASE_WIDTH-1:0] PHASE_STEP = 2'd3;

  typedef enum logic [2:0] {
    OCC_FREE,
    OCC_HOLD,
    OCC_SHIFT,
    OCC_SETTLE,
    OCC_CAPTURE,
    OCC_GAP
  } occ_state_e;

  occ_state_e                    state;
  occ_state_e                    state_next;
  logic       [SETTLE_WIDTH-1:0] count;
  logic       [SETTLE_WIDTH-1:0] count_next;
  logic       [ PHASE_WIDTH-1:0] phase;
  logic                          gate_enable;
  logic                          gate_enable_next;
  logic                          scan_enable_next;
  logic                          extest_in;
  logic                          free_run;

  // ==========================================================================
  // Inward EXTEST decode
  // ==========================================================================
  mlb_sync u_extest_sync (
    .clk    (clk),
    .rst_n  (rst_n),
    .async_i(wrap.extest_in),
    .sync_o (extest_in)
  );

  assign regs.extest_in = extest_in;

  // A run or a release keeps core_clk free under inward EXTEST, so that the
  // core can answer the quiesce and reset handshakes on its own clock.
  assign free_run       = !extest_in || occ.active;

  // ==========================================================================
  // Cadence state machine
  // ==========================================================================
  // In the shift state the low bits of count are the phase of the shift
  // cycle. In the settle state count holds the edges left before launch.
  assign phase          = count[PHASE_WIDTH-1:0];

  always_comb begin
    state_next       = state;
    count_next       = count;
    gate_enable_next = 1'b0;
    scan_enable_next = core_scan_en;

    unique case (state)
      OCC_FREE: begin
        gate_enable_next = free_run;
        if (occ.run) begin
          state_next       = OCC_HOLD;
          gate_enable_next = 1'b0;
        end
      end

      OCC_HOLD: begin
        if (!occ.run) begin
          state_next       = OCC_FREE;
          gate_enable_next = free_run;
        end else if (occ.load) begin
          state_next       = OCC_SHIFT;
          count_next       = '0;
          scan_enable_next = 1'b1;
        end
      end

      OCC_SHIFT: begin
        count_next       = SETTLE_WIDTH'(phase + 1'b1);
        gate_enable_next = (phase == PHASE_PULSE);
        if (phase == PHASE_STEP) begin
          if (!occ.run) begin
            state_next       = OCC_FREE;
            scan_enable_next = 1'b0;
            gate_enable_next = free_run;
          end else if (occ.last_shift) begin
            scan_enable_next = 1'b0;
            if (!occ.capture) begin
              state_next = OCC_HOLD;
            end else if (regs.settle == SETTLE_WIDTH'(1)) begin
              state_next       = OCC_CAPTURE;
              gate_enable_next = 1'b1;
            end else begin
              state_next = OCC_SETTLE;
              count_next = regs.settle - 1'b1;
            end
          end
        end
      end

      // stop is still honoured here because no launch pulse is committed yet
      OCC_SETTLE: begin
        if (!occ.run) begin
          state_next       = OCC_FREE;
          gate_enable_next = free_run;
        end else if (count == SETTLE_WIDTH'(1)) begin
          state_next       = OCC_CAPTURE;
          gate_enable_next = 1'b1;
        end else begin
          count_next = count - 1'b1;
        end
      end

      // capture pulse follows the launch whatever the sequencer asks
      OCC_CAPTURE: begin
        state_next       = OCC_GAP;
        gate_enable_next = 1'b1;
      end

      OCC_GAP: begin
        if (!occ.run) begin
          state_next       = OCC_FREE;
          gate_enable_next = free_run;
        end else begin
          state_next = OCC_HOLD;
        end
      end

      default: begin
        state_next       = OCC_FREE;
        gate_enable_next = 1'b1;
        scan_enable_next = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= OCC_FREE;
      count        <= '0;
      gate_enable  <= 1'b1;
      core_scan_en <= 1'b0;
    end else begin
      state        <= state_next;
      count        <= count_next;
      gate_enable  <= gate_enable_next;
      core_scan_en <= scan_enable_next;
    end
  end

  // ==========================================================================
  // Status to the sequencer
  // ==========================================================================
  assign occ.ready  = (state == OCC_HOLD);
  assign occ.free   = (state == OCC_FREE);
  assign occ.sample = (state == OCC_SHIFT) && (phase == PHASE_PULSE);
  assign occ.step   = (state == OCC_SHIFT) && (phase == PHASE_STEP);

  // ==========================================================================
  // Core clock gate
  // ==========================================================================
  mlb_clock_gate u_core_gate (
    .clk_i   (clk),
    .enable_i(gate_enable),
    .clk_o   (core_clk)
  );

endmodule
