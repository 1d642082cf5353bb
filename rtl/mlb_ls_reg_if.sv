// ============================================================================
// mlb_ls_reg_if.sv : register file to sequencer
// ============================================================================

interface mlb_ls_reg_if;

  import mlb_ls_pkg::*;

  // configuration
  logic         [    LIMIT_WIDTH-1:0] rollback_limit;
  logic         [ INTERVAL_WIDTH-1:0] ckpt_interval;
  logic         [  TIMEOUT_WIDTH-1:0] quiesce_timeout;
  logic         [  TIMEOUT_WIDTH-1:0] recovery_timeout;

  // Accepted commands, high in the access cycle of the write
  logic                               cmd_ckpt;
  logic                               cmd_selftest;
  logic                               cmd_inject;
  logic                               cmd_clear;
  logic         [    GROUP_WIDTH-1:0] cmd_group;

  // Acceptance in this cycle, from the sequencer's state
  logic                               config_allowed;
  logic                               ckpt_allowed;
  logic                               test_allowed;
  logic                               clear_allowed;

  // status
  ls_state_e                          state;
  fatal_cause_e                       cause;
  logic                               pending;
  logic                               compare_on;
  logic         [ROLLBACKS_WIDTH-1:0] rollbacks;

  // Event strobes, each high in the cycle at whose end its register bit
  // sets or its count increments. ev_mismatch marks a rollback entry and
  // also loads the first mismatch vector.
  logic                               ev_ckpt_done;
  logic                               ev_ckpt_diff;
  logic                               ev_ckpt_late;
  logic                               ev_rollback_done;
  logic                               ev_fatal;
  logic                               ev_mismatch;

  modport regs(
      output rollback_limit,
      output ckpt_interval,
      output quiesce_timeout,
      output recovery_timeout,
      output cmd_ckpt,
      output cmd_selftest,
      output cmd_inject,
      output cmd_clear,
      output cmd_group,
      input config_allowed,
      input ckpt_allowed,
      input test_allowed,
      input clear_allowed,
      input state,
      input cause,
      input pending,
      input compare_on,
      input rollbacks,
      input ev_ckpt_done,
      input ev_ckpt_diff,
      input ev_ckpt_late,
      input ev_rollback_done,
      input ev_fatal,
      input ev_mismatch
  );

  modport seq(
      input rollback_limit,
      input ckpt_interval,
      input quiesce_timeout,
      input recovery_timeout,
      input cmd_ckpt,
      input cmd_selftest,
      input cmd_inject,
      input cmd_clear,
      input cmd_group,
      output config_allowed,
      output ckpt_allowed,
      output test_allowed,
      output clear_allowed,
      output state,
      output cause,
      output pending,
      output compare_on,
      output rollbacks,
      output ev_ckpt_done,
      output ev_ckpt_diff,
      output ev_ckpt_late,
      output ev_rollback_done,
      output ev_fatal,
      output ev_mismatch
  );

endinterface
