// ============================================================================
// mlb_ls_ckpt_chk.sv : checkpoint time assertions
// ============================================================================

module mlb_ls_ckpt_chk
  import mlb_ls_pkg::*;
#(
  parameter int unsigned DELAY        = 2,
  parameter int unsigned CHAIN_LENGTH = 512,
  parameter int unsigned SE_SETTLE    = 4
) (
  input logic clk,
  input logic rst_n,

  // sequencer
  input ls_state_e state,
  input logic      ev_ckpt_done,
  input logic      ev_ckpt_diff,

  // store
  input logic bank_current
);

  // cycles from the acknowledge (cycle a) to the decision (cycle c)
  // verilog_format: off
  localparam int unsigned POST       = post_cycles(SE_SETTLE);
  localparam int unsigned CKPT_SPAN  = FRAME_CYCLES * CHAIN_LENGTH + SE_SETTLE + POST + DELAY + 3;
  localparam int unsigned SPAN_WIDTH = $clog2(CKPT_SPAN + 2) + 1;

  localparam logic [SPAN_WIDTH-1:0] SPAN_DECIDE    = SPAN_WIDTH'(CKPT_SPAN);
  localparam logic [SPAN_WIDTH-1:0] SPAN_COMMITTED = SPAN_WIDTH'(CKPT_SPAN + 1);
  localparam logic [SPAN_WIDTH-1:0] SPAN_SATURATED = '1;
  // verilog_format: on

  // ==========================================================================
  // Arming
  // ==========================================================================
  // The checker arms after three reset edges in a row, from declared zeros.
  logic [1:0] reset_held = '0;
  logic       armed = 1'b0;
  logic       checking;

  always_ff @(posedge clk) begin
    reset_held <= {reset_held[0], !rst_n};
    if (!rst_n && (&reset_held)) begin
      armed <= 1'b1;
    end
  end

  assign checking = rst_n && armed;

  // ==========================================================================
  // Cycles since the acknowledge
  // ==========================================================================
  // The sequencer leaves CKPT_QUIESCE only on the acknowledge, so span is
  // one in the first CKPT_STOP cycle. It counts through CKPT_STOP and
  // CKPT_SHIFT and holds in every other state, which leaves CKPT_SPAN + 1 in
  // the first cycle after the decision.
  ls_state_e                  state_before;
  logic                       bank_before;
  logic      [SPAN_WIDTH-1:0] span;

  always_ff @(posedge clk) begin
    bank_before <= bank_current;
    if (!rst_n) begin
      state_before <= ST_RUN;
      span         <= SPAN_SATURATED;
    end else begin
      state_before <= state;
      if (state == ST_CKPT_QUIESCE) begin
        span <= SPAN_WIDTH'(1);
      end else if (state inside {ST_CKPT_STOP, ST_CKPT_SHIFT} && span != SPAN_SATURATED) begin
        span <= span + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Checkpoint time
  // ==========================================================================
  // A mismatch in CKPT_STOP leaves for a rollback before any decision, and
  // CKPT_SHIFT takes none, so no exception is needed beyond reset.
  checkpoint_decision_time :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_CKPT_SHIFT |-> (ev_ckpt_done || ev_ckpt_diff) == (span == SPAN_DECIDE));

  checkpoint_commit_time :
  assert property (@(posedge clk) disable iff (!checking)
    bank_current != bank_before |-> state_before == ST_CKPT_SHIFT && span == SPAN_COMMITTED);

endmodule

bind mlb_ls_regs mlb_ls_ckpt_chk #(
  .DELAY       (DELAY),
  .CHAIN_LENGTH(CHAIN_LENGTH),
  .SE_SETTLE   (SE_SETTLE)
) u_mlb_ls_ckpt_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .state       (regs.state),
  .ev_ckpt_done(regs.ev_ckpt_done),
  .ev_ckpt_diff(regs.ev_ckpt_diff),
  .bank_current(shift.bank_current)
);
