// ============================================================================
// mlb_seq_chk.sv : run handshake, ARM and counter assertions
// ============================================================================

module mlb_seq_chk
  import mlb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // core handshakes
  input logic quiesce_req,
  input logic quiesce_ack,
  input logic core_reset_req,
  input logic core_reset_ack,
  input logic isolate,

  // register file
  input logic                           idle,
  input logic                           done_event,
  input logic                           reload_event,
  input logic                           armed,
  input logic                           set_held,
  input logic [  SHIFT_COUNT_WIDTH-1:0] chain_length,
  input logic [ WINDOW_COUNT_WIDTH-1:0] window_count,
  input logic [PATTERN_COUNT_WIDTH-1:0] window_patterns,

  // datapath and clock controller
  input logic prpg_load,
  input logic misr_sample,
  input logic occ_load,
  input logic occ_ready,

  // sequencer state
  input logic                           entry,
  input logic                           in_pattern,
  input logic                           first_load,
  input logic [  SHIFT_COUNT_WIDTH-1:0] shift_left,
  input logic [PATTERN_COUNT_WIDTH-1:0] pattern_left,
  input logic [ WINDOW_INDEX_WIDTH-1:0] window
);

  // ==========================================================================
  // Quiesce handshake
  // ==========================================================================
  quiesce_held_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce_req && !quiesce_ack |=> quiesce_req);

  quiesce_waits_for_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    !quiesce_req && quiesce_ack |=> !quiesce_req);

  idle_after_quiesce_low :
  assert property (@(posedge clk) disable iff (!rst_n) !idle && quiesce_ack |=> !idle);

  quiesce_outlasts_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiesce_req && (core_reset_req || core_reset_ack) |=> quiesce_req);

  // ==========================================================================
  // Core reset handshake and exit order
  // ==========================================================================
  // The first two also hold in reset, where the request is raised once the
  // acknowledge is low and a high request is kept.
  reset_rises_after_ack_low :
  assert property (@(posedge clk) !core_reset_req && core_reset_ack |=> !core_reset_req);

  reset_request_in_reset :
  assert property (@(posedge clk) !rst_n && (core_reset_req || !core_reset_ack) |=> core_reset_req);

  reset_held_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_reset_req && !core_reset_ack |=> core_reset_req);

  isolate_released_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    isolate && !(core_reset_req && core_reset_ack) |=> isolate);

  reset_dropped_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_reset_req && isolate |=> core_reset_req);

  isolate_after_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
    !isolate && !(quiesce_req && quiesce_ack) |=> !isolate);

  idle_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !quiesce_req && !core_reset_req && !isolate);

  // ==========================================================================
  // Run end
  // ==========================================================================
  done_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_event |=> !done_event);

  done_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done_event |=> idle);

  // ==========================================================================
  // Next-window set
  // ==========================================================================
  armed_holds_set :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> set_held);

  arm_taken_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n) reload_event && !entry |-> armed);

  arm_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) reload_event && !entry |=> !armed);

  reseed_only_armed :
  assert property (@(posedge clk) disable iff (!rst_n) prpg_load && !entry |-> armed && occ_load);

  armed_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !armed);

  // ==========================================================================
  // Loads and counters
  // ==========================================================================
  first_load_compacts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) first_load |-> !misr_sample);

  load_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) occ_load |-> occ_ready);

  shift_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_pattern |-> shift_left <= chain_length);

  pattern_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_pattern |-> pattern_left <= window_patterns);

  window_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_pattern |-> WINDOW_COUNT_WIDTH'(window) < window_count);

endmodule

bind mlb_seq mlb_seq_chk u_mlb_seq_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .quiesce_req    (quiesce_req),
  .quiesce_ack    (regs.quiesce_ack),
  .core_reset_req (core_reset_req),
  .core_reset_ack (regs.core_reset_ack),
  .isolate        (isolate),
  .idle           (regs.idle),
  .done_event     (done_event),
  .reload_event   (regs.reload_event),
  .armed          (armed),
  .set_held       (regs.set_held),
  .chain_length   (regs.chain_length),
  .window_count   (regs.window_count),
  .window_patterns(regs.window_patterns),
  .prpg_load      (dp.prpg_load),
  .misr_sample    (dp.misr_sample),
  .occ_load       (occ.load),
  .occ_ready      (occ.ready),
  .entry          (state == SEQ_ENTRY),
  .in_pattern     (in_pattern),
  .first_load     (first_load),
  .shift_left     (shift_left),
  .pattern_left   (pattern_left),
  .window         (window)
);
