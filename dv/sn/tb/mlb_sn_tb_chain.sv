// ============================================================================
// mlb_sn_tb_chain.sv : stand-in scan core with plain chains
// ============================================================================

module mlb_sn_tb_chain #(
  parameter int unsigned NUM_CHANNELS = 8,
  parameter int unsigned CHAIN_LENGTH = 4
) (
  input  logic                    clk,
  input  logic                    rst,
  input  logic                    scan_en,
  input  logic [NUM_CHANNELS-1:0] scan_in,
  output logic [NUM_CHANNELS-1:0] scan_out
);

  typedef logic [NUM_CHANNELS-1:0] row_t;

  row_t cell_q   [CHAIN_LENGTH];
  row_t capture_d[CHAIN_LENGTH];

  // ==========================================================================
  // Capture function
  // ==========================================================================
  // Row i takes row i xor row i+1 rotated up by one channel. The function is
  // linear, so a chain that leaves reset and runs free holds zero.
  function automatic row_t rotate(row_t row);
    return row_t'(row << 1) | row_t'(row >> (NUM_CHANNELS - 1));
  endfunction

  always_comb begin
    for (int unsigned row = 0; row < CHAIN_LENGTH; row++) begin
      capture_d[row] = cell_q[row] ^ rotate(cell_q[(row+1)%CHAIN_LENGTH]);
    end
  end

  // ==========================================================================
  // Cells
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned row = 0; row < CHAIN_LENGTH; row++) begin
        cell_q[row] <= '0;
      end
    end else if (scan_en) begin
      cell_q[0] <= scan_in;
      for (int unsigned row = 1; row < CHAIN_LENGTH; row++) begin
        cell_q[row] <= cell_q[row-1];
      end
    end else begin
      cell_q <= capture_d;
    end
  end

  assign scan_out = cell_q[CHAIN_LENGTH-1];

endmodule
