// ============================================================================
// mlb_sync.sv : two-flop synchronizer
// ============================================================================

module mlb_sync #(
  parameter int unsigned             WIDTH       = 1,
  parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [WIDTH-1:0] async_i,
  output logic [WIDTH-1:0] sync_o
);

  logic [WIDTH-1:0] meta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta   <= RESET_VALUE;
      sync_o <= RESET_VALUE;
    end else begin
      meta   <= async_i;
      sync_o <= meta;
    end
  end

endmodule
