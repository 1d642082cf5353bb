// ============================================================================
// mlb_ls_tb_core.sv : scan-testable testbench core for the lockstep pair
// ============================================================================

module mlb_ls_tb_core #(
  parameter int unsigned CHAINS      = 8,
  parameter int unsigned LENGTH      = 512,
  parameter int unsigned NUM_INPUTS  = 64,
  parameter int unsigned NUM_OUTPUTS = 64,

  localparam int unsigned NUM_FLOPS   = CHAINS * LENGTH,
  localparam int unsigned INDEX_WIDTH = 32,
  localparam int unsigned LAG_WIDTH   = 3
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   scan_en,
  input  logic [     CHAINS-1:0] scan_in,
  output logic [     CHAINS-1:0] scan_out,
  input  logic [ NUM_INPUTS-1:0] func_in,
  output logic [NUM_OUTPUTS-1:0] func_out,
  input  logic                   quiesce_req,
  output logic                   quiesce_ack,
  input  logic [  LAG_WIDTH-1:0] ack_lag,
  input  logic                   flip,
  input  logic [INDEX_WIDTH-1:0] flip_index
);

  // ==========================================================================
  // Flop layout
  // ==========================================================================
  // Flops are numbered in scan-out order, so flop k * CHAINS + n is the cell
  // k shifts away from scan_out[n], the same numbering as a store stream.
  // The quiesce acknowledge is flop 0 and its lag count flops 1 to 3, then
  // come the counter, the mixing register and the slow register. The slow
  // register reaches the outputs only when the counter wraps, so an upset
  // there stays hidden from the compare for up to 2^COUNT_WIDTH cycles.
  // verilog_format: off
  localparam int unsigned QUARTER     = (NUM_FLOPS - 1 - LAG_WIDTH) / 4;
  localparam int unsigned COUNT_WIDTH = (QUARTER < 16) ? QUARTER : 16;
  localparam int unsigned MIX_WIDTH   = (QUARTER < 48) ? QUARTER : 48;
  localparam int unsigned LAG_LSB     = 1;
  localparam int unsigned COUNT_LSB   = LAG_LSB + LAG_WIDTH;
  localparam int unsigned MIX_LSB     = COUNT_LSB + COUNT_WIDTH;
  localparam int unsigned SLOW_LSB    = MIX_LSB + MIX_WIDTH;
  localparam int unsigned SLOW_WIDTH  = NUM_FLOPS - SLOW_LSB;
  localparam int unsigned BLOCK_WIDTH = 192;
  localparam int unsigned BLOCKS      = (NUM_FLOPS + BLOCK_WIDTH - 1) / BLOCK_WIDTH;
  // verilog_format: on

  // Every third flop resets to one, except the handshake flops.
  localparam logic [BLOCK_WIDTH-1:0] BLOCK = {(BLOCK_WIDTH / 3) {3'b100}};
  localparam logic [BLOCKS*BLOCK_WIDTH-1:0] PATTERN = {BLOCKS{BLOCK}};
  localparam logic [NUM_FLOPS-1:0] RESET_STATE = {PATTERN[NUM_FLOPS-1:COUNT_LSB], COUNT_LSB'(0)};

  if (NUM_FLOPS < 16) begin : g_size_check
    $error("mlb_ls_tb_core: CHAINS * LENGTH is below 16");
  end

  logic [  NUM_FLOPS-1:0] state_q;
  logic [  NUM_FLOPS-1:0] func_d;
  logic [  NUM_FLOPS-1:0] shift_d;
  logic [  NUM_FLOPS-1:0] next_d;

  logic                   ack_q;
  logic [  LAG_WIDTH-1:0] lag_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [  MIX_WIDTH-1:0] mix_q;
  logic [ SLOW_WIDTH-1:0] slow_q;

  logic                   ack_d;
  logic [  LAG_WIDTH-1:0] lag_d;
  logic                   hold;
  logic                   wrap;
  logic [  MIX_WIDTH-1:0] input_fold;
  logic                   input_parity;
  logic [  MIX_WIDTH-1:0] mix_d;

  assign ack_q   = state_q[0];
  assign lag_q   = state_q[LAG_LSB+:LAG_WIDTH];
  assign count_q = state_q[COUNT_LSB+:COUNT_WIDTH];
  assign mix_q   = state_q[MIX_LSB+:MIX_WIDTH];
  assign slow_q  = state_q[SLOW_LSB+:SLOW_WIDTH];

  // ==========================================================================
  // Quiesce handshake
  // ==========================================================================
  always_comb begin
    ack_d = ack_q;
    lag_d = lag_q;
    if (!quiesce_req) begin
      ack_d = 1'b0;
      lag_d = '0;
    end else if (!ack_q) begin
      if (lag_q == ack_lag) begin
        ack_d = 1'b1;
      end else begin
        lag_d = lag_q + 1'b1;
      end
    end
  end

  assign hold        = quiesce_req && ack_q;
  assign quiesce_ack = ack_q;

  // ==========================================================================
  // Function
  // ==========================================================================
  always_comb begin
    input_fold = '0;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      input_fold[i%MIX_WIDTH] ^= func_in[i];
    end
  end

  assign input_parity = ^func_in;
  assign wrap = &count_q;

  // The slow register folds into the mixing register once per counter period.
  assign mix_d        = {mix_q[MIX_WIDTH-2:0], mix_q[MIX_WIDTH-1]}
                      ^ input_fold
                      ^ MIX_WIDTH'(wrap && ^slow_q);

  always_comb begin
    if (hold) begin
      func_d = state_q;
    end else begin
      func_d = {
        slow_q[0] ^ input_parity, slow_q[SLOW_WIDTH-1:1], mix_d, count_q + 1'b1, lag_d, ack_d
      };
    end
  end

  // ==========================================================================
  // Scan path and upset injection
  // ==========================================================================
  assign shift_d  = {scan_in, state_q[NUM_FLOPS-1:CHAINS]};
  assign scan_out = state_q[CHAINS-1:0];

  always_comb begin
    next_d = scan_en ? shift_d : func_d;
    if (flip && (flip_index < NUM_FLOPS)) begin
      next_d[flip_index] = ~next_d[flip_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RESET_STATE;
    end else begin
      state_q <= next_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  for (genvar j = 0; j < NUM_OUTPUTS; j++) begin : g_out
    assign func_out[j] = mix_q[j%MIX_WIDTH] ^ (func_in[j%NUM_INPUTS] & count_q[j%COUNT_WIDTH]);
  end

endmodule
