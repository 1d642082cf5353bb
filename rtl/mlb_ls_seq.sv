// ============================================================================
// mlb_ls_seq.sv : checkpoint, rollback and fatal sequencer
// ============================================================================

module mlb_ls_seq
  import mlb_ls_pkg::*;
#(
  parameter int unsigned DELAY      = 2,
  parameter int unsigned NUM_CHAINS = 8
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               main_quiesce_ack,
  input  logic               recovery_ack,
  output logic               recovery_req,
  output logic               fault_event,
  output logic               alarm_p,
  output logic               alarm_n,
         mlb_ls_line_if.seq  line,
         mlb_ls_cmp_if.seq   cmp,
         mlb_ls_shift_if.seq shift,
         mlb_ls_reg_if.seq   regs
);

  localparam bit HAVE_CHAINS = (NUM_CHAINS > 0);

  // The interval timer of RUN and the wait count of every other state share
  // one counter, which needs the timer's width only with chains.
  localparam int unsigned CYCLE_WIDTH = HAVE_CHAINS ? INTERVAL_WIDTH : TIMEOUT_WIDTH;

  // short in-state counts use the low bits of the counter
  localparam int unsigned STOP_CYCLES = DELAY + 2;
  localparam int unsigned STEP_SPAN = (STOP_CYCLES > CORE_RESET_CYCLES) ? STOP_CYCLES
                                                                         : CORE_RESET_CYCLES;
  localparam int unsigned STEP_WIDTH = $clog2(STEP_SPAN);
  localparam int unsigned REFILL_WIDTH = $clog2(DELAY + 2);

  localparam logic [STEP_WIDTH-1:0] STOP_LAST = STEP_WIDTH'(DELAY + 1);
  localparam logic [STEP_WIDTH-1:0] RESET_LAST = STEP_WIDTH'(CORE_RESET_CYCLES - 1);
  localparam logic [REFILL_WIDTH-1:0] REFILL_START = REFILL_WIDTH'(DELAY + 1);

  ls_state_e                          state;
  ls_state_e                          state_next;
  logic                               leaving;
  fatal_cause_e                       cause;
  logic         [    CYCLE_WIDTH-1:0] count;
  logic         [  TIMEOUT_WIDTH-1:0] count_limit;
  logic                               flag;
  logic         [   REFILL_WIDTH-1:0] refill;
  logic         [ROLLBACKS_WIDTH-1:0] rollbacks;

  logic                               run;
  logic                               core_rst_n;
  logic                               quiesce_req;
  logic                               isolate;

  logic                               in_window;
  logic                               next_window;
  logic                               late;
  logic                               compare_on;
  logic                               refilled;
  logic                               entry;
  logic                               ckpt_end;
  logic                               commit;
  logic                               limit_reached;
  logic                               expired;
  logic                               stop_last;
  logic                               ckpt_start;
  logic                               pending;
  logic                               ack_seen;
  logic                               recover;
  logic                               restore_start;
  logic                               wait_expired;
  logic                               recovery_fault;
  logic                               fatal_entry;
  logic                               rollback_done;
  logic                               stop_end;
  logic                               unused_inputs;

  // ==========================================================================
  // Decisions
  // ==========================================================================
  // cmp.mismatch arrives late from the group register, so it passes only an
  // AND and an OR on its way to the safe load of the hold register.
  assign in_window = state inside {ST_RUN, ST_CKPT_QUIESCE, ST_CKPT_STOP};
  assign ckpt_end = (state == ST_CKPT_SHIFT) && shift.done;
  assign commit = ckpt_end && !shift.state_diff;
  assign entry = (cmp.mismatch && in_window) || (ckpt_end && shift.state_diff);
  assign limit_reached = (rollbacks >= regs.rollback_limit);

  assign count_limit = (HAVE_CHAINS && state == ST_CKPT_QUIESCE) ? regs.quiesce_timeout
                                                                  : regs.recovery_timeout;
  assign expired = (count[TIMEOUT_WIDTH-1:0] == count_limit);
  assign stop_last = (count[STEP_WIDTH-1:0] == STOP_LAST);

  assign ack_seen = recovery_ack || flag;
  assign recover = (state == ST_RB_WAIT_HIGH) && ack_seen && line.pair_stopped;
  assign restore_start = HAVE_CHAINS && recover && shift.bank_valid;

  assign wait_expired = expired && (((state == ST_RB_WAIT_LOW) && recovery_ack)
                                    || ((state == ST_RB_WAIT_HIGH) && !ack_seen)
                                    || ((state == ST_RB_RELEASE) && recovery_ack));
  assign recovery_fault = wait_expired || ((state == ST_RB_RESTORE) && shift.done && !shift.crc_ok);
  assign fatal_entry = (entry && limit_reached) || recovery_fault;
  assign rollback_done = (state == ST_RB_RELEASE) && !recovery_ack;
  assign late = (state == ST_CKPT_QUIESCE) && !main_quiesce_ack && expired && !flag;

  // ==========================================================================
  // Checkpoint start
  // ==========================================================================
  if (HAVE_CHAINS) begin : g_timer
    logic due;

    assign due = (regs.ckpt_interval != '0) && (count >= regs.ckpt_interval);
    assign ckpt_start = (state == ST_RUN) && (due || pending) && !main_quiesce_ack
                        && !cmp.selftest_busy && !regs.cmd_selftest;

    // A mismatch in the start cycle is a rollback entry, which drops the
    // pending request with the command of the same cycle.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending <= 1'b0;
      end else begin
        pending <= (pending || regs.cmd_ckpt) && !ckpt_start && !cmp.mismatch;
      end
    end
  end else begin : g_no_timer
    logic unused_timer;

    assign unused_timer = ^{regs.ckpt_interval, regs.cmd_ckpt, regs.quiesce_timeout};
    assign ckpt_start   = 1'b0;
    assign pending      = 1'b0;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always_comb begin
    state_next = state;
    leaving    = 1'b0;

    unique case (state)
      ST_RUN: begin
        if (ckpt_start) begin
          state_next = ST_CKPT_QUIESCE;
          leaving    = 1'b1;
        end
      end

      ST_CKPT_QUIESCE: begin
        if (main_quiesce_ack) begin
          state_next = ST_CKPT_STOP;
          leaving    = 1'b1;
        end
      end

      ST_CKPT_STOP: begin
        if (stop_last) begin
          state_next = ST_CKPT_SHIFT;
          leaving    = 1'b1;
        end
      end

      ST_CKPT_SHIFT: begin
        if (shift.done) begin
          state_next = ST_RUN;
          leaving    = 1'b1;
        end
      end

      ST_RB_WAIT_LOW: begin
        if (!recovery_ack) begin
          state_next = ST_RB_WAIT_HIGH;
          leaving    = 1'b1;
        end
      end

      ST_RB_WAIT_HIGH: begin
        if (recover) begin
          state_next = restore_start ? ST_RB_RESTORE : ST_RB_CORE_RESET;
          leaving    = 1'b1;
        end
      end

      ST_RB_RESTORE: begin
        if (shift.done) begin
          state_next = ST_RB_RELEASE;
          leaving    = 1'b1;
        end
      end

      ST_RB_CORE_RESET: begin
        if (count[STEP_WIDTH-1:0] == RESET_LAST) begin
          state_next = ST_RB_RELEASE;
          leaving    = 1'b1;
        end
      end

      ST_RB_RELEASE: begin
        if (!recovery_ack) begin
          state_next = ST_RUN;
          leaving    = 1'b1;
        end
      end

      default: begin
        state_next = ST_FATAL;
      end
    endcase

    if (recovery_fault) begin
      state_next = ST_FATAL;
      leaving    = 1'b1;
    end

    if (entry) begin
      state_next = limit_reached ? ST_FATAL : ST_RB_WAIT_LOW;
      leaving    = 1'b1;
    end
  end

  // ==========================================================================
  // State and core controls
  // ==========================================================================
  assign next_window = state_next inside {ST_RUN, ST_CKPT_QUIESCE, ST_CKPT_STOP};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_RUN;
      run          <= 1'b1;
      core_rst_n   <= 1'b0;
      quiesce_req  <= 1'b0;
      isolate      <= 1'b1;
      recovery_req <= 1'b0;
      fault_event  <= 1'b0;
      alarm_p      <= 1'b0;
      alarm_n      <= 1'b1;
    end else begin
      state        <= state_next;
      run          <= state_next inside {ST_RUN, ST_CKPT_QUIESCE, ST_RB_CORE_RESET, ST_FATAL};
      core_rst_n   <= !(state_next inside {ST_RB_CORE_RESET, ST_FATAL});
      quiesce_req  <= state_next inside {ST_CKPT_QUIESCE, ST_CKPT_STOP, ST_CKPT_SHIFT};
      isolate      <= !next_window || (state == ST_CKPT_STOP);
      recovery_req <= state_next inside {ST_RB_WAIT_HIGH, ST_RB_RESTORE, ST_RB_CORE_RESET};
      fault_event  <= entry;
      alarm_p      <= (state_next == ST_FATAL);
      alarm_n      <= (state_next != ST_FATAL);
    end
  end

  assign line.run         = run;
  assign line.core_rst_n  = core_rst_n;
  assign line.quiesce_req = quiesce_req;

  // ==========================================================================
  // Cycle counter and flag
  // ==========================================================================
  // The count restarts at zero in the first cycle of every state and
  // saturates, so in RUN it is the interval timer. The flag records a late
  // quiesce already reported, or a recovery_ack already seen. A jump from an
  // unused code to FATAL leaves both as they are, because FATAL reads neither.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      flag  <= 1'b0;
    end else begin
      count <= !leaving ? (count + 1'b1) | {CYCLE_WIDTH{&count}} : '0;
      flag  <= !leaving && (flag || ((state == ST_CKPT_QUIESCE) ? expired : recovery_ack));
    end
  end

  // ==========================================================================
  // Compare window, rollbacks and fatal cause
  // ==========================================================================
  // refill counts the run-enabled cycles that a resume still needs, so the
  // current cycle is the last one needed when refill is one and run is high.
  // Stopped cycles of a checkpoint do not count. The compare opens D cycles
  // after the resume, on the main core's outputs of the resume cycle itself,
  // because both cores then start from the same state with the same inputs.
  assign refilled = (refill == '0) || ((refill == REFILL_WIDTH'(1)) && run);
  assign compare_on = rst_n && line.checker_rst_n && refilled && in_window
                      && !((state == ST_CKPT_STOP) && stop_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill    <= '0;
      rollbacks <= '0;
      cause     <= CAUSE_NONE;
    end else begin
      refill <= in_window ? refill - REFILL_WIDTH'(run && refill != '0) : REFILL_START;

      if (commit || (regs.cmd_clear && !cmp.mismatch)) begin
        rollbacks <= '0;
      end else if (rollback_done && rollbacks != '1) begin
        rollbacks <= rollbacks + 1'b1;
      end

      if (fatal_entry) begin
        cause <= entry ? CAUSE_LIMIT : (state == ST_RB_RESTORE) ? CAUSE_CRC : CAUSE_TIMEOUT;
      end
    end
  end

  // ==========================================================================
  // Compare unit
  // ==========================================================================
  assign cmp.compare_on        = compare_on;
  assign cmp.isolate           = isolate;
  assign cmp.safe_load         = entry || recovery_fault;
  assign cmp.abort             = entry;
  assign cmp.selftest_start    = regs.cmd_selftest && !cmp.mismatch;
  assign cmp.inject            = rst_n && regs.cmd_inject && !cmp.mismatch;
  assign cmp.inject_group      = regs.cmd_group;

  // ==========================================================================
  // Shift requests
  // ==========================================================================
  assign stop_end              = (state == ST_CKPT_STOP) && stop_last && !cmp.mismatch;

  assign shift.start           = HAVE_CHAINS && (stop_end || restore_start);
  assign shift.restore         = HAVE_CHAINS && (state inside {ST_RB_WAIT_HIGH, ST_RB_RESTORE});
  assign shift.commit          = HAVE_CHAINS && commit;

  // ==========================================================================
  // Register file
  // ==========================================================================
  assign regs.config_allowed   = state inside {ST_RUN, ST_FATAL};
  assign regs.ckpt_allowed     = HAVE_CHAINS && (state == ST_RUN);
  assign regs.test_allowed     = (state == ST_RUN) && compare_on && !cmp.selftest_busy;
  assign regs.clear_allowed    = (state == ST_RUN);
  assign regs.state            = state;
  assign regs.cause            = cause;
  assign regs.pending          = pending;
  assign regs.compare_on       = compare_on;
  assign regs.rollbacks        = rollbacks;

  assign regs.ev_mismatch      = entry;
  assign regs.ev_ckpt_done     = commit;
  assign regs.ev_ckpt_diff     = ckpt_end && shift.state_diff;
  assign regs.ev_ckpt_late     = late;
  assign regs.ev_rollback_done = rollback_done;
  assign regs.ev_fatal         = fatal_entry;

  // scan enable and the checker's run enable have no load here
  assign unused_inputs         = shift.scan_en ^ line.checker_run;

endmodule
