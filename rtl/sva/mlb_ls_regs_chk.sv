// ============================================================================
// mlb_ls_regs_chk.sv : APB, refusal, event and interrupt assertions
// ============================================================================

module mlb_ls_regs_chk
  import mlb_ls_pkg::*;
#(
  parameter int unsigned COMPARE_GROUPS = 8,
  parameter int unsigned NUM_CHAINS     = 8
) (
  input logic clk,
  input logic rst_n,

  // APB
  input logic                  psel,
  input logic                  penable,
  input logic                  pwrite,
  input logic [ADDR_WIDTH-1:0] paddr,
  input logic [DATA_WIDTH-1:0] pwdata,
  input logic [STRB_WIDTH-1:0] pstrb,
  input logic                  pready,
  input logic                  pslverr,
  input logic                  irq,

  // acceptance from the sequencer
  input logic config_allowed,
  input logic ckpt_allowed,
  input logic test_allowed,
  input logic clear_allowed,

  // stored state
  input logic [   LIMIT_WIDTH-1:0] rollback_limit,
  input logic [    NUM_EVENTS-1:0] irq_enable,
  input logic [INTERVAL_WIDTH-1:0] ckpt_interval,
  input logic [ TIMEOUT_WIDTH-1:0] quiesce_timeout,
  input logic [ TIMEOUT_WIDTH-1:0] recovery_timeout,
  input logic [    NUM_EVENTS-1:0] events,
  input logic [COMPARE_GROUPS-1:0] first_mismatch,
  input logic [   COUNT_WIDTH-1:0] ckpt_count,
  input logic [   COUNT_WIDTH-1:0] rollback_count,
  input logic [   COUNT_WIDTH-1:0] mismatch_count,

  // command strobes
  input logic cmd_ckpt,
  input logic cmd_selftest,
  input logic cmd_inject,
  input logic cmd_clear,

  // event strobes
  input logic                      ev_ckpt_done,
  input logic                      ev_ckpt_diff,
  input logic                      ev_ckpt_late,
  input logic                      ev_rollback_done,
  input logic                      ev_fatal,
  input logic                      ev_mismatch,
  input logic                      selftest_done,
  input logic                      selftest_fail,
  input logic [COMPARE_GROUPS-1:0] groups
);

  // ==========================================================================
  // Arming
  // ==========================================================================
  // In simulation the synchronized reset and every flop start from random
  // values. The checks wait for three reset edges in a row.
  logic [1:0] reset_held = '0;
  logic       armed = 1'b0;
  logic       suspended;
  logic       checking;

  always_ff @(posedge clk) begin
    reset_held <= {reset_held[0], !rst_n};
    if (!rst_n && (&reset_held)) begin
      armed <= 1'b1;
    end
  end

  // A testbench that writes a count through the hierarchy forces suspended
  // high for those cycles, which holds off this checker alone.
  assign suspended = 1'b0;
  assign checking  = rst_n && armed && !suspended;

  // ==========================================================================
  // Reference refusal
  // ==========================================================================
  logic                      access;
  logic                      expected_refused;
  logic                      command_refused;
  logic                      taken_write;
  logic                      config_write;
  logic [    NUM_EVENTS-1:0] events_set;
  logic [    NUM_EVENTS-1:0] events_clear;
  logic [COMPARE_GROUPS-1:0] first_clear;

  assign access = psel && penable && pready;

  // only the command and clearing fields are checked here
  logic unused_wdata;

  assign unused_wdata = ^pwdata;

  always_comb begin
    unique case (pwdata[CMD_BITS-1:0])
      4'b0001: command_refused = !ckpt_allowed;
      4'b0010: command_refused = !test_allowed;
      4'b0100: command_refused = !test_allowed || (32'(pwdata[11:8]) >= COMPARE_GROUPS);
      4'b1000: command_refused = !clear_allowed;
      default: command_refused = 1'b1;
    endcase
  end

  always_comb begin
    if (paddr[1:0] != 2'b00 || paddr > REG_MISMATCH_COUNT) begin
      expected_refused = 1'b1;
    end else if (!pwrite) begin
      expected_refused = 1'b0;
    end else if (pstrb != 4'hF) begin
      expected_refused = 1'b1;
    end else begin
      unique case (paddr)
        REG_CTRL, REG_CKPT_INTERVAL, REG_QUIESCE_TIMEOUT, REG_RECOVERY_TIMEOUT:
        expected_refused = !config_allowed;
        REG_COMMAND: expected_refused = command_refused;
        REG_EVENTS, REG_FIRST_MISMATCH: expected_refused = 1'b0;
        default: expected_refused = 1'b1;
      endcase
    end
  end

  assign taken_write = access && pwrite && !expected_refused;
  assign config_write = taken_write && paddr inside {REG_CTRL, REG_CKPT_INTERVAL,
                                                     REG_QUIESCE_TIMEOUT, REG_RECOVERY_TIMEOUT};

  // checkpoint events never set without chains
  assign events_set = {
    ev_fatal,
    selftest_done && selftest_fail,
    ev_rollback_done,
    {3{NUM_CHAINS > 0}} & {ev_ckpt_late, ev_ckpt_diff, ev_ckpt_done}
  };

  assign events_clear = (taken_write && paddr == REG_EVENTS) ? pwdata[NUM_EVENTS-1:0] : '0;
  assign first_clear = (taken_write && paddr == REG_FIRST_MISMATCH)
                     ? pwdata[COMPARE_GROUPS-1:0] : '0;

  // ==========================================================================
  // APB response
  // ==========================================================================
  pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  pready_high_outside_reset :
  assert property (@(posedge clk) rst_n |-> pready);

  pslverr_only_with_ready :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready);

  pslverr_by_rules :
  assert property (@(posedge clk) disable iff (!checking) access |-> pslverr == expected_refused);

  // ==========================================================================
  // Refused transfers change nothing
  // ==========================================================================
  refused_no_command :
  assert property (@(posedge clk) disable iff (!checking)
    access && expected_refused |-> !(cmd_ckpt || cmd_selftest || cmd_inject || cmd_clear));

  refused_keeps_config :
  assert property (@(posedge clk) disable iff (!checking) access && expected_refused |=> $stable(
      {rollback_limit, irq_enable, ckpt_interval, quiesce_timeout, recovery_timeout}
  ));

  refused_clears_no_event :
  assert property (@(posedge clk) disable iff (!checking) access && expected_refused |=> (($past(
      events
  ) & ~events) == '0));

  refused_keeps_first_mismatch :
  assert property (@(posedge clk) disable iff (!checking)
    access && expected_refused && (first_mismatch != '0) |=> $stable(
      first_mismatch
  ));

  config_kept_without_write :
  assert property (@(posedge clk) disable iff (!checking) !config_write |=> $stable(
      {rollback_limit, irq_enable, ckpt_interval, quiesce_timeout, recovery_timeout}
  ));

  one_command_at_a_time :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {cmd_ckpt, cmd_selftest, cmd_inject, cmd_clear}
  ));

  command_only_taken :
  assert property (@(posedge clk) disable iff (!checking)
    (cmd_ckpt || cmd_selftest || cmd_inject || cmd_clear) |-> taken_write && paddr == REG_COMMAND);

  // ==========================================================================
  // Events and interrupt
  // ==========================================================================
  events_set_by_strobe :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> (events | ~$past(
      events_set
  )) == '1);

  events_only_cleared_by_write :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> ($past(
      events & ~events_clear
  ) & ~events) == '0);

  events_only_set_by_strobe :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> (events & ~$past(
      events
  ) & ~$past(
      events_set
  )) == '0);

  events_clear_in_reset :
  assert property (@(posedge clk) disable iff (!armed) $past(!rst_n) |-> events == '0);

  irq_from_events :
  assert property (@(posedge clk) disable iff (!armed) irq == (rst_n && (|(events & irq_enable))));

  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // ==========================================================================
  // First mismatch and counts
  // ==========================================================================
  first_mismatch_loads_when_empty :
  assert property (@(posedge clk) disable iff (!checking)
    ev_mismatch && ((first_mismatch & ~first_clear) == '0) |=> first_mismatch == $past(
      groups
  ));

  first_mismatch_kept :
  assert property (@(posedge clk) disable iff (!checking)
    (first_mismatch & ~first_clear) != '0 |=> first_mismatch == $past(
      first_mismatch & ~first_clear
  ));

  ckpt_count_steps :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> ckpt_count == $past(
      ckpt_count
  ) + COUNT_WIDTH'($past(
      ev_ckpt_done && ckpt_count != '1 && NUM_CHAINS > 0
  )));

  rollback_count_steps :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> rollback_count == $past(
      rollback_count
  ) + COUNT_WIDTH'($past(
      ev_rollback_done && rollback_count != '1
  )));

  mismatch_count_steps :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> mismatch_count == $past(
      mismatch_count
  ) + COUNT_WIDTH'($past(
      ev_mismatch && mismatch_count != '1
  )));

  counts_clear_in_reset :
  assert property (@(posedge clk) disable iff (!armed) $past(
      !rst_n
  ) |-> {ckpt_count, rollback_count, mismatch_count} == '0);

endmodule

bind mlb_ls_regs mlb_ls_regs_chk #(
  .COMPARE_GROUPS(COMPARE_GROUPS),
  .NUM_CHAINS    (NUM_CHAINS)
) u_mlb_ls_regs_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .psel            (psel),
  .penable         (penable),
  .pwrite          (pwrite),
  .paddr           (paddr),
  .pwdata          (pwdata),
  .pstrb           (pstrb),
  .pready          (pready),
  .pslverr         (pslverr),
  .irq             (irq),
  .config_allowed  (regs.config_allowed),
  .ckpt_allowed    (regs.ckpt_allowed),
  .test_allowed    (regs.test_allowed),
  .clear_allowed   (regs.clear_allowed),
  .rollback_limit  (rollback_limit),
  .irq_enable      (irq_enable),
  .ckpt_interval   (ckpt_interval),
  .quiesce_timeout (quiesce_timeout),
  .recovery_timeout(recovery_timeout),
  .events          (events),
  .first_mismatch  (first_mismatch),
  .ckpt_count      (counts[COUNT_CKPT]),
  .rollback_count  (counts[COUNT_ROLLBACK]),
  .mismatch_count  (counts[COUNT_MISMATCH]),
  .cmd_ckpt        (regs.cmd_ckpt),
  .cmd_selftest    (regs.cmd_selftest),
  .cmd_inject      (regs.cmd_inject),
  .cmd_clear       (regs.cmd_clear),
  .ev_ckpt_done    (regs.ev_ckpt_done),
  .ev_ckpt_diff    (regs.ev_ckpt_diff),
  .ev_ckpt_late    (regs.ev_ckpt_late),
  .ev_rollback_done(regs.ev_rollback_done),
  .ev_fatal        (regs.ev_fatal),
  .ev_mismatch     (regs.ev_mismatch),
  .selftest_done   (cmp.selftest_done),
  .selftest_fail   (cmp.selftest_fail),
  .groups          (cmp.groups)
);
