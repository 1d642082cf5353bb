// ============================================================================
// mlb_clock_gate.sv : latch-based integrated clock gate
// ============================================================================

module mlb_clock_gate (
  input  logic clk_i,
  input  logic enable_i,
  output logic clk_o
);

  logic enable_latched;

  // enable latch, transparent while the clock is low
  always_latch begin
    if (!clk_i) begin
      enable_latched = enable_i;
    end
  end

  assign clk_o = clk_i & enable_latched;

endmodule
