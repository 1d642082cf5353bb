// ============================================================================
// mlb_cmp.sv : X-mask, space compactor and MISR
// ============================================================================

module mlb_cmp
  import mlb_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 32
) (
  input logic                          clk,
  input logic                          rst_n,
        mlb_dp_if.cmp                  dp,
  input logic         [NUM_CHAINS-1:0] scan_out
);

  localparam int unsigned NUM_LINES = MISR_WIDTH;
  localparam int unsigned NUM_ROUNDS = (NUM_CHAINS + NUM_LINES - 1) / NUM_LINES;
  localparam int unsigned PADDED = NUM_ROUNDS * NUM_LINES;

  // ==========================================================================
  // Active mask
  // ==========================================================================
  logic                  mask_clk;
  logic [NUM_CHAINS-1:0] mask;

  mlb_clock_gate u_mask_gate (
    .clk_i   (clk),
    .enable_i(dp.mask_load | ~rst_n),
    .clk_o   (mask_clk)
  );

  always_ff @(posedge mask_clk) begin
    mask <= {NUM_CHAINS{rst_n}} & dp.mask_next;
  end

  // ==========================================================================
  // Compactor, chain c onto line c mod 32
  // ==========================================================================
  logic [NUM_CHAINS-1:0] unmasked;
  logic [    PADDED-1:0] observed;
  logic [ NUM_LINES-1:0] lines;

  assign unmasked = scan_out & ~mask;
  assign observed = PADDED'(unmasked);

  always_comb begin
    lines = '0;
    for (int r = 0; r < NUM_ROUNDS; r++) begin
      lines ^= observed[r*NUM_LINES+:NUM_LINES];
    end
  end

  assign dp.lines = lines;

  // ==========================================================================
  // MISR
  // ==========================================================================
  logic                  misr_clk;
  logic                  misr_keep;
  logic [MISR_WIDTH-1:0] misr;
  logic [MISR_WIDTH-1:0] misr_next;

  assign misr_keep = rst_n & ~dp.misr_clear;
  assign misr_next = {MISR_WIDTH{misr_keep}}
                   & ({misr[MISR_WIDTH-2:0], 1'b0}
                      ^ ({MISR_WIDTH{misr[MISR_WIDTH-1]}} & MISR_POLY)
                      ^ lines);

  mlb_clock_gate u_misr_gate (
    .clk_i   (clk),
    .enable_i(dp.misr_clear | dp.misr_sample | ~rst_n),
    .clk_o   (misr_clk)
  );

  always_ff @(posedge misr_clk) begin
    misr <= misr_next;
  end

  assign dp.misr = misr;

endmodule
