// ============================================================================
// mlb_wsp_chk.sv : serial port and register-access checks
// ============================================================================

module mlb_wsp_chk
  import mlb_pkg::*;
(
  input logic                       wrck,
  input logic                       wrstn,
  input logic                       select_wir,
  input logic                       shift_wr,
  input logic                       capture_wr,
  input logic                       update_wr,
  input logic [                5:0] mode,
  input logic [      WIR_WIDTH-1:0] wir,
  input logic                       req,
  input logic                       ack_sync,
  input logic                       write,
  input logic [WORD_ADDR_WIDTH-1:0] addr,
  input logic [     DATA_WIDTH-1:0] wdata,
  input logic                       done,
  input logic                       extest_in,
  input logic                       extest_out,
  input logic                       safe,
  input logic                       wbr_select,
  input logic                       wbr_parallel
);

  // ==========================================================================
  // Helpers
  // ==========================================================================
  logic wir_update;
  logic reset_seen;

  assign wir_update = select_wir & update_wr & ~shift_wr & ~capture_wr;

  // High at a WRCK edge when WRSTN fell since the previous edge, because the
  // mode flops and the request clear without a clock.
  always_ff @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      reset_seen <= 1'b1;
    end else begin
      reset_seen <= 1'b0;
    end
  end

  // WRCK may first run long after power-up. Properties that look at past
  // values wait for two WRCK edges, because before them the sampled history
  // is the random initial state. The count is simulation-only state.
  int unsigned wrck_edges;

  initial begin
    wrck_edges = 0;
  end

  always @(posedge wrck) begin
    if (wrck_edges < 2) begin
      wrck_edges <= wrck_edges + 1;
    end
  end

  default clocking @(posedge wrck);
  endclocking

  default disable iff (!wrstn || wrck_edges < 2);

  // ==========================================================================
  // Instruction
  // ==========================================================================
  mlb_wsp_mode_update_only :
  assert property (!wir_update |=> $stable(mode) || reset_seen);

  mlb_wsp_mode_needs_select_wir :
  assert property (!select_wir |=> $stable(mode) || reset_seen);

  mlb_wsp_functional_update :
  assert property (wir_update && !(wir inside {WIR_EXTEST_IN, WIR_EXTEST_IN_PAR,
      WIR_EXTEST_OUT, WIR_EXTEST_OUT_PAR, WIR_ISOLATE_BYPASS})
    |=> (!extest_in && !extest_out && !safe) || reset_seen);

  mlb_wsp_parallel_is_wbr :
  assert property (wbr_parallel |-> wbr_select);

  mlb_wsp_extest_is_wbr :
  assert property (extest_in || extest_out |-> wbr_select);

  mlb_wsp_one_extest :
  assert property (!(extest_in && extest_out));

  mlb_wsp_safe_alone :
  assert property (safe |-> !wbr_select);

  // WRSTN alone leaves the wrapper transparent
  mlb_wsp_mode_clear_in_reset :
  assert property (disable iff (1'b0) !wrstn |-> mode == '0);

  // ==========================================================================
  // Register-access request
  // ==========================================================================
  mlb_wsp_req_held_until_ack :
  assert property (req && !ack_sync |=> req || reset_seen);

  mlb_wsp_req_not_while_ack :
  assert property (!req && ack_sync |=> !req);

  mlb_wsp_bundle_stable :
  assert property (req |=> $stable({write, addr, wdata}) || reset_seen);

  mlb_wsp_done_idle :
  assert property (done |-> !req);

endmodule

bind mlb_wsp mlb_wsp_chk u_mlb_wsp_chk (
  .wrck        (wrck),
  .wrstn       (wrstn),
  .select_wir  (select_wir),
  .shift_wr    (shift_wr),
  .capture_wr  (capture_wr),
  .update_wr   (update_wr),
  .mode        (mode),
  .wir         (wir),
  .req         (racc.req),
  .ack_sync    (ack_sync),
  .write       (racc.write),
  .addr        (racc.addr),
  .wdata       (racc.wdata),
  .done        (done),
  .extest_in   (wrap.extest_in),
  .extest_out  (wrap.extest_out),
  .safe        (wrap.safe),
  .wbr_select  (wrap.wbr_select),
  .wbr_parallel(wrap.wbr_parallel)
);
