// ============================================================================
// mlb_sig_ring.sv : window signature ring, 16 words
// ============================================================================

// Every access moves the whole ring one word, so it is built as a shift ring
// behind one clock gate. A pointer array would need a 16-to-1 read mux and a
// write decoder, which cost more than the flops they save on rotations.
module mlb_sig_ring
  import mlb_pkg::*;
(
  input  logic                  clk,
  input  logic                  shift,
  input  logic [MISR_WIDTH-1:0] tail,
  output logic [MISR_WIDTH-1:0] head
);

  localparam int unsigned DEPTH = NUM_WINDOWS_MAX;

  logic                             ring_clk;
  logic [DEPTH-1:0][MISR_WIDTH-1:0] words;

  mlb_clock_gate u_ring_gate (
    .clk_i   (clk),
    .enable_i(shift),
    .clk_o   (ring_clk)
  );

  // storage, no reset
  always_ff @(posedge ring_clk) begin
    words <= {tail, words[DEPTH-1:1]};
  end

  assign head = words[0];

endmodule
