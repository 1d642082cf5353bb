// ============================================================================
// mlb_clock_gate_asap7.sv : clock gate mapped to the ASAP7 ICG cell
// ============================================================================

module mlb_clock_gate (
  input  logic clk_i,
  input  logic enable_i,
  output logic clk_o
);

  // The test enable takes the enable too, which leaves the function as it
  // is and needs no tie cell in every gate's module.
  ICGx1_ASAP7_75t_R u_icg (
    .GCLK(clk_o),
    .ENA (enable_i),
    .SE  (enable_i),
    .CLK (clk_i)
  );

endmodule
