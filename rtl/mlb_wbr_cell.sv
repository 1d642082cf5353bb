// ============================================================================
// mlb_wbr_cell.sv : wrapper boundary cell
// ============================================================================

module mlb_wbr_cell (
  input  logic shift_clk,
  input  logic capture,
  input  logic shift,
  input  logic update_open,
  input  logic cfi,
  input  logic si,
  input  logic test,
  input  logic pass,
  input  logic forced_value,
  output logic so,
  output logic update_q,
  output logic cfo
);

  // Selects arrive decoded and one-hot, so each mux below maps to one AND-OR
  // cell. Capture and shift never both pulse the shift-stage clock.

  // shift stage
  always_ff @(posedge shift_clk) begin
    so <= (capture & cfi) | (shift & si);
  end

  // Update stage is an intended latch, open only in the WRCK high phase
  // after an update edge while the shift stage is stable. Verilator reports
  // NOLATCH for it when the cell sits behind the shared clock gates.
  /* verilator lint_off NOLATCH */
  always_latch begin
    if (update_open) begin
      update_q = so;
    end
  end
  /* verilator lint_on NOLATCH */

  // functional output
  assign cfo = (test & update_q) | (pass & cfi) | forced_value;

endmodule
