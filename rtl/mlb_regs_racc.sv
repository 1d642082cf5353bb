// ============================================================================
// mlb_regs_racc.sv : clk side of the 1500 register access
// ============================================================================

module mlb_regs_racc
  import mlb_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             apb_phase,
  input  logic            [DATA_WIDTH-1:0] read_data,
  input  logic                             access_error,
  output logic                             execute,
         mlb_racc_if.regs                  racc
);

  // ==========================================================================
  // Request synchronizer
  // ==========================================================================
  logic request_sync;

  mlb_sync u_sync_request (
    .clk    (clk),
    .rst_n  (rst_n),
    .async_i(racc.req),
    .sync_o (request_sync)
  );

  // ==========================================================================
  // Handshake state
  // ==========================================================================
  // The two warm-up states skip the synchronizer's reset value, so the first
  // sample taken in RACC_CHECK is the real request level after reset.
  typedef enum logic [2:0] {
    RACC_WARM0   = 3'd0,
    RACC_WARM1   = 3'd1,
    RACC_CHECK   = 3'd2,
    RACC_IDLE    = 3'd3,
    RACC_PENDING = 3'd4,
    RACC_ACK     = 3'd5
  } racc_state_e;

  racc_state_e state;
  racc_state_e state_next;
  logic        refuse;

  assign execute = rst_n & (state == RACC_PENDING) & !apb_phase;
  assign refuse  = rst_n & (state == RACC_CHECK) & request_sync;

  always_comb begin
    state_next = state;
    unique case (state)
      RACC_WARM0:   state_next = RACC_WARM1;
      RACC_WARM1:   state_next = RACC_CHECK;
      RACC_CHECK:   state_next = request_sync ? RACC_ACK : RACC_IDLE;
      RACC_IDLE:    if (request_sync) state_next = RACC_PENDING;
      RACC_PENDING: if (!apb_phase) state_next = RACC_ACK;
      RACC_ACK:     if (!request_sync) state_next = RACC_IDLE;
      default:      state_next = RACC_WARM0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= RACC_WARM0;
      racc.ack <= 1'b0;
    end else begin
      state    <= state_next;
      racc.ack <= (state_next == RACC_ACK);
    end
  end

  // ==========================================================================
  // Response holding register
  // ==========================================================================
  // Kept through rst_n so that an access whose acknowledge was cut by the
  // reset still reads back its data on the WRCK side. A request refused at
  // reset exit sets only the error bit.
  always_ff @(posedge clk) begin
    if (execute) begin
      racc.rdata <= read_data;
    end
    if (execute || refuse) begin
      racc.error <= refuse || access_error;
    end
  end

endmodule
