// ============================================================================
// mlb_prpg.sv : pattern generator, phase shifter and weighting
// ============================================================================

module mlb_prpg
  import mlb_pkg::*;
  import mlb_taps_pkg::*;
#(
  parameter int unsigned NUM_CHAINS  = 32,
  parameter int unsigned NUM_FUNC_IN = 32
) (
  input  logic                             clk,
  input  logic                             rst_n,
         mlb_dp_if.prpg                    dp,
         mlb_edt_if.prpg                   edt,
         mlb_wrap_if.prpg                  wrap,
  output logic            [NUM_CHAINS-1:0] scan_in
);

  localparam int unsigned CODE_WIDTH = $bits(weight_e);

  if (NUM_CHAINS > MAX_CHAINS || NUM_FUNC_IN > MAX_FUNC_IN) begin : g_size_check
    $error("mlb_prpg: NUM_CHAINS or NUM_FUNC_IN exceeds the tap table");
  end

  // ==========================================================================
  // LFSR state
  // ==========================================================================
  logic                  state_clk;
  logic                  state_enable;
  logic                  take_seed;
  logic                  take_step;
  logic [LFSR_WIDTH-1:0] injected;
  logic [LFSR_WIDTH-1:0] advanced;
  logic [LFSR_WIDTH-1:0] state_next;
  logic [LFSR_WIDTH-1:0] state;

  // tester channels, EDT only
  always_comb begin
    injected = '0;
    for (int k = 0; k < EDT_CHANNELS; k++) begin
      injected[EDT_INJECT_STAGE[k]] = edt.inject[k] & dp.edt_mode;
    end
  end

  assign advanced = {state[LFSR_WIDTH-2:0], 1'b0}
                  ^ ({LFSR_WIDTH{state[LFSR_WIDTH-1]}} & PRPG_POLY)
                  ^ injected;

  // load over step, and an EDT load clears the state
  assign take_seed = rst_n & dp.prpg_load & ~dp.edt_mode;
  assign take_step = rst_n & ~dp.prpg_load;
  assign state_next = ({LFSR_WIDTH{take_seed}} & dp.seed) | ({LFSR_WIDTH{take_step}} & advanced);

  // The state only moves on a strobe, so a gated clock replaces the hold mux.
  // The gate stays open in reset for the synchronous clear.
  assign state_enable = dp.prpg_load | dp.prpg_step | ~rst_n;

  mlb_clock_gate u_state_gate (
    .clk_i   (clk),
    .enable_i(state_enable),
    .clk_o   (state_clk)
  );

  always_ff @(posedge state_clk) begin
    state <= state_next;
  end

  assign dp.seed_zero = (dp.seed == '0);

  // ==========================================================================
  // Weight decode per group
  // ==========================================================================
  logic [NUM_GROUPS-1:0] and_first;
  logic [NUM_GROUPS-1:0] and_second;
  logic [NUM_GROUPS-1:0] or_first;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    weight_e code;

    assign code = dp.edt_mode ? WEIGHT_HALF : weight_e'(dp.weight[g*CODE_WIDTH+:CODE_WIDTH]);
    assign and_first[g] = (code == WEIGHT_QUARTER) || (code == WEIGHT_EIGHTH);
    assign and_second[g] = (code == WEIGHT_EIGHTH);
    assign or_first[g] = (code == WEIGHT_THREE_QUARTER);
  end

  // ==========================================================================
  // Phase shifter and chain heads
  // ==========================================================================
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    localparam int unsigned GROUP = c % NUM_GROUPS;

    logic shifted;
    logic first;
    logic second;

    assign shifted = state[CHAIN_TAP[c][0]] ^ state[CHAIN_TAP[c][1]] ^ state[CHAIN_TAP[c][2]];
    assign first = state[WEIGHT_TAP[c][0]];
    assign second = state[WEIGHT_TAP[c][1]];

    assign scan_in[c] = (shifted & (first | ~and_first[GROUP]) & (second | ~and_second[GROUP]))
                      | (first & or_first[GROUP]);
  end

  // ==========================================================================
  // Input-cell bits
  // ==========================================================================
  for (genvar i = 0; i < NUM_FUNC_IN; i++) begin : g_input
    assign wrap.run_bits[i] = state[INPUT_TAP[i][0]] ^ state[INPUT_TAP[i][1]];
  end

endmodule
