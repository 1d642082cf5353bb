// ============================================================================
// mlb_ls_seq_chk.sv : sequencer handshake, rollback and alarm assertions
// ============================================================================

module mlb_ls_seq_chk
  import mlb_ls_pkg::*;
#(
  parameter int unsigned DELAY      = 2,
  parameter int unsigned NUM_CHAINS = 8
) (
  input logic clk,
  input logic rst_n,

  // sequencer state
  input ls_state_e    state,
  input fatal_cause_e cause,

  // core and SoC handshakes
  input logic run,
  input logic core_rst_n,
  input logic checker_rst_n,
  input logic quiesce_req,
  input logic main_quiesce_ack,
  input logic pair_stopped,
  input logic recovery_req,
  input logic recovery_ack,
  input logic fault_event,
  input logic alarm_p,
  input logic alarm_n,

  // compare unit
  input logic compare_on,
  input logic isolate,
  input logic safe_load,
  input logic mismatch,
  input logic selftest_start,
  input logic selftest_busy,

  // shift unit and store
  input logic shift_start,
  input logic shift_scan_en,
  input logic shift_done,
  input logic shift_commit,
  input logic state_diff,
  input logic crc_ok,
  input logic bank_valid,

  // register file
  input logic [    LIMIT_WIDTH-1:0] rollback_limit,
  input logic [  TIMEOUT_WIDTH-1:0] quiesce_timeout,
  input logic [  TIMEOUT_WIDTH-1:0] recovery_timeout,
  input logic                       cmd_selftest,
  input logic [ROLLBACKS_WIDTH-1:0] rollbacks,
  input logic                       ev_ckpt_late
);

  // ==========================================================================
  // Arming
  // ==========================================================================
  // The checker arms after three reset edges in a row, from declared zeros,
  // because simulation may start every flop from a random value.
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
  // Helper state
  // ==========================================================================
  localparam int unsigned DWELL_WIDTH = TIMEOUT_WIDTH + 1;
  localparam int unsigned AGE_WIDTH = 3;

  localparam logic [DWELL_WIDTH-1:0] DWELL_SATURATED = '1;
  localparam logic [AGE_WIDTH-1:0] AGE_SATURATED = '1;

  ls_state_e                   state_before;
  logic                        entered;
  logic                        in_window;
  logic                        rollback_entry;
  logic                        ckpt_commit;
  logic                        recovery_wait;
  logic                        wait_holds;
  logic                        wait_step;
  logic                        quiesce_acked;
  logic                        ack_seen;
  logic                        ack_seen_kept;
  logic      [DWELL_WIDTH-1:0] dwell;
  logic      [DWELL_WIDTH-1:0] dwell_kept;
  logic      [DWELL_WIDTH-1:0] wait_count;
  logic      [DWELL_WIDTH-1:0] wait_count_kept;
  logic      [  AGE_WIDTH-1:0] window_age;

  assign entered = (state != state_before);
  assign in_window = state inside {ST_RUN, ST_CKPT_QUIESCE, ST_CKPT_STOP};
  assign ckpt_commit = (state == ST_CKPT_SHIFT) && shift_done && !state_diff;
  assign rollback_entry = (mismatch && in_window)
                          || ((state == ST_CKPT_SHIFT) && shift_done && state_diff);
  assign recovery_wait = state inside {ST_RB_WAIT_LOW, ST_RB_WAIT_HIGH, ST_RB_RELEASE};

  // Counts of the current state, zero in its first cycle. dwell counts
  // every cycle, wait_count only those in which the wait has not ended, and
  // ack_seen is a recovery_ack seen high in an earlier RB_WAIT_HIGH cycle.
  assign dwell = entered ? '0 : dwell_kept;
  assign wait_count = entered ? '0 : wait_count_kept;
  assign ack_seen = !entered && ack_seen_kept;
  assign wait_step = recovery_wait && !wait_holds && (wait_count != DWELL_SATURATED);
  assign wait_holds = (state == ST_RB_WAIT_HIGH) ? (recovery_ack || ack_seen) : !recovery_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_before    <= ST_RUN;
      quiesce_acked   <= 1'b0;
      ack_seen_kept   <= 1'b0;
      dwell_kept      <= '0;
      wait_count_kept <= '0;
      window_age      <= AGE_SATURATED;
    end else begin
      state_before    <= state;
      quiesce_acked   <= quiesce_req && (quiesce_acked || main_quiesce_ack);
      ack_seen_kept   <= ack_seen || ((state == ST_RB_WAIT_HIGH) && recovery_ack);
      dwell_kept      <= dwell + DWELL_WIDTH'(dwell != DWELL_SATURATED);
      wait_count_kept <= wait_count + DWELL_WIDTH'(wait_step);

      if (!in_window) begin
        window_age <= '0;
      end else if (window_age != AGE_SATURATED) begin
        window_age <= window_age + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Alarm pair and fatal state
  // ==========================================================================
  alarm_complementary :
  assert property (@(posedge clk) armed |-> alarm_p != alarm_n);

  alarm_shows_fatal :
  assert property (@(posedge clk) disable iff (!checking) armed |-> alarm_p == (state == ST_FATAL));

  fatal_absorbing :
  assert property (@(posedge clk) disable iff (!checking) state == ST_FATAL |=> state == ST_FATAL);

  fatal_cause_kept :
  assert property (@(posedge clk) disable iff (!checking) state == ST_FATAL |=> $stable(
      cause
  ) && cause != CAUSE_NONE);

  fatal_holds_pair :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_FATAL |-> run && !core_rst_n && !quiesce_req && !recovery_req && isolate);

  reset_values :
  assert property (@(posedge clk) armed && !rst_n |=>
    state == ST_RUN && run && !core_rst_n && !quiesce_req && !recovery_req && !fault_event
      && isolate && !alarm_p && alarm_n);

  // ==========================================================================
  // Quiesce handshake
  // ==========================================================================
  quiesce_raised_from_run :
  assert property (@(posedge clk) disable iff (!checking) $rose(
      quiesce_req
  ) |-> $past(
      state == ST_RUN && !main_quiesce_ack
  ));

  quiesce_kept_until_ack :
  assert property (@(posedge clk) disable iff (!checking)
    quiesce_req && !quiesce_acked && !rollback_entry |=> quiesce_req);

  quiesce_dropped_at_end :
  assert property (@(posedge clk) disable iff (!checking) $fell(
      quiesce_req
  ) |-> $past(
      rollback_entry || ckpt_commit
  ));

  quiesce_wait_goes_on :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_CKPT_QUIESCE && !main_quiesce_ack && !rollback_entry |=>
      state == ST_CKPT_QUIESCE);

  quiesce_late_once :
  assert property (@(posedge clk) disable iff (!checking)
    ev_ckpt_late |-> state == ST_CKPT_QUIESCE && !main_quiesce_ack
      && dwell == DWELL_WIDTH'(quiesce_timeout));

  quiesce_late_reported :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_CKPT_QUIESCE && !main_quiesce_ack && dwell == DWELL_WIDTH'(quiesce_timeout)
      |-> ev_ckpt_late);

  resume_quiesce_low :
  assert property (@(posedge clk) disable iff (!checking) $rose(run) |-> !quiesce_req);

  // ==========================================================================
  // Rollback entry
  // ==========================================================================
  entry_effects :
  assert property (@(posedge clk) disable iff (!checking)
    rollback_entry |-> safe_load ##1 fault_event && !quiesce_req && isolate
      && (state == ST_FATAL ? run && !core_rst_n : !run));

  entry_escalates :
  assert property (@(posedge clk) disable iff (!checking)
    rollback_entry && rollbacks >= rollback_limit |=> state == ST_FATAL && cause == CAUSE_LIMIT);

  entry_rolls_back :
  assert property (@(posedge clk) disable iff (!checking)
    rollback_entry && rollbacks < rollback_limit |=> state == ST_RB_WAIT_LOW);

  fault_event_from_entry :
  assert property (@(posedge clk) disable iff (!checking) fault_event |-> $past(rollback_entry));

  // ==========================================================================
  // Recovery handshake
  // ==========================================================================
  recovery_raised_on_ack_low :
  assert property (@(posedge clk) disable iff (!checking) $rose(
      recovery_req
  ) |-> $past(
      state == ST_RB_WAIT_LOW && !recovery_ack
  ));

  recovery_request_states :
  assert property (@(posedge clk) disable iff (!checking)
    recovery_req == (state inside {ST_RB_WAIT_HIGH, ST_RB_RESTORE, ST_RB_CORE_RESET}));

  recovery_wait_bounded :
  assert property (@(posedge clk) disable iff (!checking)
    recovery_wait && !wait_holds |-> wait_count <= DWELL_WIDTH'(recovery_timeout));

  recovery_wait_expires :
  assert property (@(posedge clk) disable iff (!checking)
    recovery_wait && !wait_holds && wait_count == DWELL_WIDTH'(recovery_timeout) |=>
      state == ST_FATAL && cause == CAUSE_TIMEOUT);

  recovery_low_seen :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_RB_WAIT_LOW && !recovery_ack |=> state == ST_RB_WAIT_HIGH);

  recovery_starts :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_RB_WAIT_HIGH && (recovery_ack || ack_seen) && pair_stopped |=>
      state inside {ST_RB_RESTORE, ST_RB_CORE_RESET});

  recovery_waits_for_pair :
  assert property (@(posedge clk) disable iff (!checking)
    state inside {ST_RB_RESTORE, ST_RB_CORE_RESET} && $past(
      state == ST_RB_WAIT_HIGH
  ) |-> $past(
      pair_stopped && (recovery_ack || ack_seen)
  ));

  release_resumes :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_RB_RELEASE && !recovery_ack |=> state == ST_RUN && run && !isolate);

  // ==========================================================================
  // Restore and core reset
  // ==========================================================================
  restore_needs_bank :
  assert property (@(posedge clk) disable iff (!checking) state == ST_RB_RESTORE && $past(
      state == ST_RB_WAIT_HIGH
  ) |-> $past(
      bank_valid && shift_start
  ) && NUM_CHAINS > 0);

  core_reset_without_bank :
  assert property (@(posedge clk) disable iff (!checking) state == ST_RB_CORE_RESET && $past(
      state == ST_RB_WAIT_HIGH
  ) |-> $past(
      !bank_valid
  ) || NUM_CHAINS == 0);

  restore_crc_fatal :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_RB_RESTORE && shift_done && !crc_ok |=> state == ST_FATAL && cause == CAUSE_CRC);

  restore_crc_good :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_RB_RESTORE && shift_done && crc_ok |=> state == ST_RB_RELEASE);

  core_reset_clocked :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_RB_CORE_RESET |-> run && !core_rst_n && dwell < DWELL_WIDTH'(CORE_RESET_CYCLES));

  core_reset_released :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_RB_CORE_RESET && dwell == DWELL_WIDTH'(CORE_RESET_CYCLES - 1) |=>
      state == ST_RB_RELEASE && core_rst_n && !run);

  // ==========================================================================
  // Checkpoint, compare window and self-test
  // ==========================================================================
  ckpt_start_rule :
  assert property (@(posedge clk) disable iff (!checking) state == ST_CKPT_QUIESCE && $past(
      state == ST_RUN
  ) |-> $past(
      !main_quiesce_ack && !selftest_busy && !cmd_selftest
  ) && NUM_CHAINS > 0);

  ckpt_stop_length :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_CKPT_STOP |-> dwell <= DWELL_WIDTH'(DELAY + 1) && !run);

  ckpt_shift_start :
  assert property (@(posedge clk) disable iff (!checking) state == ST_CKPT_SHIFT && $past(
      state == ST_CKPT_STOP
  ) |-> $past(
      shift_start
  ));

  ckpt_commit_only :
  assert property (@(posedge clk) disable iff (!checking) shift_commit |-> ckpt_commit);

  compare_only_in_window :
  assert property (@(posedge clk) disable iff (!checking)
    compare_on |-> in_window && !(state == ST_CKPT_STOP && dwell == DWELL_WIDTH'(DELAY + 1)));

  compare_masked_after_resume :
  assert property (@(posedge clk) disable iff (!checking)
    compare_on |-> window_age >= AGE_WIDTH'(DELAY));

  compare_live_in_run :
  assert property (@(posedge clk) disable iff (!checking)
    state == ST_RUN && window_age >= AGE_WIDTH'(DELAY) && checker_rst_n |-> compare_on);

  selftest_rule :
  assert property (@(posedge clk) disable iff (!checking)
    selftest_start |-> state == ST_RUN && compare_on && !selftest_busy);

  // ==========================================================================
  // Isolation and shifting states
  // ==========================================================================
  isolated_through_rollback :
  assert property (@(posedge clk) disable iff (!checking)
    state inside {ST_RB_WAIT_LOW, ST_RB_WAIT_HIGH, ST_RB_RESTORE, ST_RB_CORE_RESET, ST_RB_RELEASE,
                  ST_FATAL} |-> isolate);

  // with the clock unit's rule that a pulse needs scan enable, no pulse
  // comes outside these two states
  scan_enable_only_while_shifting :
  assert property (@(posedge clk) disable iff (!checking)
    shift_scan_en |-> state inside {ST_CKPT_SHIFT, ST_RB_RESTORE});

endmodule

bind mlb_ls_seq mlb_ls_seq_chk #(
  .DELAY     (DELAY),
  .NUM_CHAINS(NUM_CHAINS)
) u_mlb_ls_seq_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .state           (state),
  .cause           (cause),
  .run             (line.run),
  .core_rst_n      (line.core_rst_n),
  .checker_rst_n   (line.checker_rst_n),
  .quiesce_req     (line.quiesce_req),
  .main_quiesce_ack(main_quiesce_ack),
  .pair_stopped    (line.pair_stopped),
  .recovery_req    (recovery_req),
  .recovery_ack    (recovery_ack),
  .fault_event     (fault_event),
  .alarm_p         (alarm_p),
  .alarm_n         (alarm_n),
  .compare_on      (cmp.compare_on),
  .isolate         (cmp.isolate),
  .safe_load       (cmp.safe_load),
  .mismatch        (cmp.mismatch),
  .selftest_start  (cmp.selftest_start),
  .selftest_busy   (cmp.selftest_busy),
  .shift_start     (shift.start),
  .shift_scan_en   (shift.scan_en),
  .shift_done      (shift.done),
  .shift_commit    (shift.commit),
  .state_diff      (shift.state_diff),
  .crc_ok          (shift.crc_ok),
  .bank_valid      (shift.bank_valid),
  .rollback_limit  (regs.rollback_limit),
  .quiesce_timeout (regs.quiesce_timeout),
  .recovery_timeout(regs.recovery_timeout),
  .cmd_selftest    (regs.cmd_selftest),
  .rollbacks       (regs.rollbacks),
  .ev_ckpt_late    (regs.ev_ckpt_late)
);
