// ============================================================================
// mlb_regs_chk.sv : APB, register-access and interrupt assertions
// ============================================================================

module mlb_regs_chk
  import mlb_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 32
) (
  input logic clk,
  input logic rst_n,

  // APB
  input logic psel,
  input logic penable,
  input logic pready,
  input logic pslverr,
  input logic irq,

  // shared access port
  input logic access,
  input logic access_error,

  // stored state
  input logic                           status_done,
  input logic                           status_reloaded,
  input logic [                    1:0] irq_enable,
  input logic                           reload,
  input logic                           mode,
  input logic [         LFSR_WIDTH-1:0] seed,
  input logic [  SHIFT_COUNT_WIDTH-1:0] chain_length,
  input logic [ WINDOW_COUNT_WIDTH-1:0] window_count,
  input logic [PATTERN_COUNT_WIDTH-1:0] window_patterns,
  input logic [       SETTLE_WIDTH-1:0] settle,
  input logic [       WEIGHT_WIDTH-1:0] weight,
  input logic [         NUM_CHAINS-1:0] mask_next,
  input logic [         MISR_WIDTH-1:0] expected,

  // strobes to the sequencer
  input logic start,
  input logic abort,
  input logic arm,
  input logic ring_push,
  input logic ring_pop,

  // register-access crossing
  input logic                  request_sync,
  input logic                  execute,
  input logic                  ack,
  input logic [DATA_WIDTH-1:0] ack_rdata,
  input logic                  ack_error
);

  logic refused;

  assign refused = access & access_error;

  // ==========================================================================
  // APB response
  // ==========================================================================
  pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  pready_high_after_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> pready);

  pslverr_in_access_phase :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready);

  // ==========================================================================
  // Refused access changes nothing
  // ==========================================================================
  refused_keeps_config :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> $stable(
      {
        reload,
        mode,
        seed,
        chain_length,
        window_count,
        window_patterns,
        settle,
        weight,
        mask_next,
        expected,
        irq_enable
      }
  ));

  refused_keeps_status :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> !$fell(
      status_done
  ) && !$fell(
      status_reloaded
  ));

  refused_no_strobe :
  assert property (@(posedge clk) refused |-> !(start || abort || arm || ring_push || ring_pop));

  // ==========================================================================
  // Register-access handshake
  // ==========================================================================
  // WRSTN can withdraw a request after the clk side has seen it, and the
  // access then still completes. Track a seen request until its acknowledge.
  logic request_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || ack) begin
      request_seen <= 1'b0;
    end else if (request_sync) begin
      request_seen <= 1'b1;
    end
  end

  ack_after_request :
  assert property (@(posedge clk) $rose(ack) |-> $past(request_sync || request_seen));

  ack_held_while_request :
  assert property (@(posedge clk) disable iff (!rst_n) ack && request_sync |=> ack);

  ack_dropped_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) ack && !request_sync |=> !ack);

  ack_response_stable :
  assert property (@(posedge clk) ack && $past(ack) |-> $stable(ack_rdata) && $stable(ack_error));

  ack_low_in_reset :
  assert property (@(posedge clk) !$past(rst_n) |-> !ack);

  execute_outside_apb :
  assert property (@(posedge clk) execute |-> !(psel && penable));

  execute_outside_reset :
  assert property (@(posedge clk) execute |-> rst_n && !ack);

  execute_then_ack :
  assert property (@(posedge clk) disable iff (!rst_n) execute |=> ack);

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  irq_formula :
  assert property (@(posedge clk)
    irq == ((status_done && irq_enable[0]) || (status_reloaded && irq_enable[1])));

endmodule

bind mlb_regs mlb_regs_chk #(
  .NUM_CHAINS(NUM_CHAINS)
) u_mlb_regs_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .psel           (psel),
  .penable        (penable),
  .pready         (pready),
  .pslverr        (pslverr),
  .irq            (irq),
  .access         (access),
  .access_error   (access_error),
  .status_done    (status_done),
  .status_reloaded(status_reloaded),
  .irq_enable     (irq_enable),
  .reload         (regs.reload),
  .mode           (regs.mode),
  .seed           (dp.seed),
  .chain_length   (regs.chain_length),
  .window_count   (regs.window_count),
  .window_patterns(regs.window_patterns),
  .settle         (regs.settle),
  .weight         (dp.weight),
  .mask_next      (dp.mask_next),
  .expected       (regs.expected),
  .start          (regs.start),
  .abort          (regs.abort),
  .arm            (regs.arm),
  .ring_push      (regs.ring_push),
  .ring_pop       (regs.ring_pop),
  .request_sync   (u_racc.request_sync),
  .execute        (racc_execute),
  .ack            (racc.ack),
  .ack_rdata      (racc.rdata),
  .ack_error      (racc.error)
);
