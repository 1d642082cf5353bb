// ============================================================================
// mlb_reset_sync.sv : reset synchronizer for the clk domain
// ============================================================================

module mlb_reset_sync (
  input  logic clk,
  input  logic rst_n_i,
  output logic rst_n_o
);

  logic meta;

  // assertion and release both pass through the two flops
  always_ff @(posedge clk) begin
    meta    <= rst_n_i;
    rst_n_o <= meta;
  end

endmodule
