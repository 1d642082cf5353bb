// ============================================================================
// mlb_edt.sv : production-scan channel capture and response fold
// ============================================================================

module mlb_edt
  import mlb_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
         mlb_edt_if.edt                 edt,
         mlb_dp_if.edt                  dp,
  input  logic          [PAR_WIDTH-1:0] wpi,
  output logic          [PAR_WIDTH-1:0] wpo
);

  localparam int unsigned MARKER_BIT = EDT_CHANNELS;
  localparam int unsigned READY_BIT = EDT_CHANNELS;
  localparam int unsigned NUM_LINES = MISR_WIDTH;

  // Outside a session WPI carries WRCK-domain boundary data. Every path from
  // WPI into a clk flop is therefore gated by active, so nothing samples it.
  logic live;

  assign live       = rst_n & edt.active;

  // ==========================================================================
  // Tester channels
  // ==========================================================================
  // The PRPG takes the word at the edge that ends the tick, so the channels
  // need no flop of their own.
  assign edt.inject = {EDT_CHANNELS{live & edt.shift_tick}} & wpi[EDT_CHANNELS-1:0];

  // ==========================================================================
  // Marker
  // ==========================================================================
  logic aligned;

  always_ff @(posedge clk) begin
    aligned <= live & (aligned | wpi[MARKER_BIT]);
  end

  assign edt.aligned = aligned;

  // ==========================================================================
  // Response fold, line j onto output j mod 4
  // ==========================================================================
  logic [EDT_CHANNELS-1:0] folded;
  logic [EDT_CHANNELS-1:0] folded_q;
  logic [EDT_CHANNELS-1:0] response;

  always_comb begin
    folded = '0;
    for (int j = 0; j < NUM_LINES; j += EDT_CHANNELS) begin
      folded ^= dp.lines[j+:EDT_CHANNELS];
    end
  end

  // Two stages centre the tester's strobe window on the MISR sample, so
  // WPO holds the fold of d_i from edge R+4i-3 through edge R+4i.
  always_ff @(posedge clk) begin
    folded_q <= {EDT_CHANNELS{live}} & folded;
    response <= {EDT_CHANNELS{live}} & folded_q;
  end

  // ==========================================================================
  // Parallel outputs
  // ==========================================================================
  always_comb begin
    wpo                   = '0;
    wpo[EDT_CHANNELS-1:0] = {EDT_CHANNELS{edt.active}} & response;
    wpo[READY_BIT]        = edt.active & ~aligned;
  end

  // WPI[7:5] have no function in production scan
  logic unused_wpi;

  assign unused_wpi = ^wpi[PAR_WIDTH-1:MARKER_BIT+1];

endmodule
