// ============================================================================
// mlb_ls_isolate_formal.sv : SAFE_OUT through rollback and fatal harness
// ============================================================================

module mlb_ls_isolate_formal
  import mlb_ls_pkg::*;
#(
  parameter int unsigned                   NUM_OUTPUTS    = 2,
  parameter int unsigned                   COMPARE_GROUPS = 2,
  parameter logic        [NUM_OUTPUTS-1:0] SAFE_OUT       = 2'b10,
  parameter int unsigned                   DELAY          = 2,
  parameter int unsigned                   NUM_CHAINS     = 1
) (
  input logic clk,
  input logic rst_n,

  // cores and SoC, free
  input logic [NUM_OUTPUTS-1:0] main_out,
  input logic                   main_quiesce_ack,
  input logic [NUM_OUTPUTS-1:0] checker_out,
  input logic                   checker_quiesce_ack,
  input logic                   recovery_ack,

  // register file, free
  input logic [   LIMIT_WIDTH-1:0] rollback_limit,
  input logic [INTERVAL_WIDTH-1:0] ckpt_interval,
  input logic [ TIMEOUT_WIDTH-1:0] quiesce_timeout,
  input logic [ TIMEOUT_WIDTH-1:0] recovery_timeout,
  input logic                      cmd_ckpt,
  input logic                      cmd_selftest,
  input logic                      cmd_inject,
  input logic                      cmd_clear,
  input logic [   GROUP_WIDTH-1:0] cmd_group,

  // shift engine, scan path and store, free
  input logic scan_en,
  input logic done,
  input logic state_diff,
  input logic crc_ok,
  input logic bank_valid
);

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_ls_line_if line_if ();
  mlb_ls_out_if #(.NUM_OUTPUTS(NUM_OUTPUTS)) out_if ();
  mlb_ls_cmp_if #(.COMPARE_GROUPS(COMPARE_GROUPS)) cmp_if ();
  mlb_ls_shift_if shift_if ();
  mlb_ls_reg_if reg_if ();

  logic                   soc_in;
  logic                   checker_in;
  logic [NUM_OUTPUTS-1:0] soc_out;
  logic                   recovery_req;
  logic                   fault_event;
  logic                   alarm_p;
  logic                   alarm_n;

  assign soc_in                  = 1'b0;
  assign reg_if.rollback_limit   = rollback_limit;
  assign reg_if.ckpt_interval    = ckpt_interval;
  assign reg_if.quiesce_timeout  = quiesce_timeout;
  assign reg_if.recovery_timeout = recovery_timeout;
  assign reg_if.cmd_ckpt         = cmd_ckpt;
  assign reg_if.cmd_selftest     = cmd_selftest;
  assign reg_if.cmd_inject       = cmd_inject;
  assign reg_if.cmd_clear        = cmd_clear;
  assign reg_if.cmd_group        = cmd_group;
  assign shift_if.scan_en        = scan_en;
  assign shift_if.done           = done;
  assign shift_if.state_diff     = state_diff;
  assign shift_if.crc_ok         = crc_ok;
  assign shift_if.bank_valid     = bank_valid;

  mlb_ls_stagger #(
    .NUM_INPUTS (1),
    .NUM_OUTPUTS(NUM_OUTPUTS),
    .DELAY      (DELAY)
  ) u_stagger (
    .clk             (clk),
    .rst_n           (rst_n),
    .soc_in          (soc_in),
    .main_out        (main_out),
    .main_quiesce_ack(main_quiesce_ack),
    .checker_in      (checker_in),
    .line            (line_if.stagger),
    .outs            (out_if.stagger)
  );

  mlb_ls_cmp #(
    .NUM_OUTPUTS   (NUM_OUTPUTS),
    .COMPARE_GROUPS(COMPARE_GROUPS),
    .SAFE_OUT      (SAFE_OUT)
  ) u_cmp (
    .clk                (clk),
    .rst_n              (rst_n),
    .main_out           (main_out),
    .checker_out        (checker_out),
    .checker_quiesce_ack(checker_quiesce_ack),
    .soc_out            (soc_out),
    .outs               (out_if.cmp),
    .cmp                (cmp_if.cmp)
  );

  mlb_ls_seq #(
    .DELAY     (DELAY),
    .NUM_CHAINS(NUM_CHAINS)
  ) u_seq (
    .clk             (clk),
    .rst_n           (rst_n),
    .main_quiesce_ack(main_quiesce_ack),
    .recovery_ack    (recovery_ack),
    .recovery_req    (recovery_req),
    .fault_event     (fault_event),
    .alarm_p         (alarm_p),
    .alarm_n         (alarm_n),
    .line            (line_if.seq),
    .cmp             (cmp_if.seq),
    .shift           (shift_if.seq),
    .regs            (reg_if.seq)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // rollback is high from the cycle after a rollback entry or a recovery
  // fault until the first RUN cycle, and reset_last in the cycle after a
  // reset edge.
  logic reset_seen = 1'b0;
  logic reset_last;
  logic rollback;
  logic resumed;

  assign resumed = (reg_if.state == ST_RUN);

  always_ff @(posedge clk) begin
    reset_last <= !rst_n;
    if (!rst_n) begin
      reset_seen <= 1'b1;
      rollback   <= 1'b0;
    end else if (cmp_if.safe_load) begin
      rollback <= 1'b1;
    end else if (resumed) begin
      rollback <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (reset_seen) begin
      safe_in_reset : assert (!reset_last || soc_out == SAFE_OUT);

      safe_through_rollback : assert (!(rollback && !resumed) || soc_out == SAFE_OUT);

      safe_in_fatal : assert (reg_if.state != ST_FATAL || soc_out == SAFE_OUT);

      entry_loads_safe : assert (!u_seq.entry || cmp_if.safe_load);

      alarm_complementary : assert (alarm_p != alarm_n);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (reset_seen && rst_n) begin
      cover_rollback_resume : cover (rollback && resumed && soc_out != SAFE_OUT);
      cover_fatal : cover (reg_if.state == ST_FATAL && !reset_last);
    end
  end

endmodule
