// ============================================================================
// mlb_ls_ckpt_formal.sv : checkpoint and restore shifting with the sequencer
// ============================================================================

module mlb_ls_ckpt_formal
  import mlb_ls_pkg::*;
#(
  parameter int unsigned DELAY        = 2,
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 2,
  parameter int unsigned SE_SETTLE    = 4
) (
  input logic clk,
  input logic rst_n_in,

  // cores and SoC, free
  input logic                  main_quiesce_ack_in,
  input logic                  recovery_ack_in,
  input logic [NUM_CHAINS-1:0] main_scan_out_in,
  input logic [NUM_CHAINS-1:0] checker_scan_out_in,

  // compare unit, free
  input logic mismatch_in,
  input logic selftest_busy_in,

  // register file, free
  input logic [   LIMIT_WIDTH-1:0] rollback_limit_in,
  input logic [INTERVAL_WIDTH-1:0] ckpt_interval_in,
  input logic [ TIMEOUT_WIDTH-1:0] quiesce_timeout_in,
  input logic [ TIMEOUT_WIDTH-1:0] recovery_timeout_in,
  input logic                      cmd_ckpt_in,
  input logic                      cmd_selftest_in,
  input logic                      cmd_inject_in,
  input logic                      cmd_clear_in,
  input logic [   GROUP_WIDTH-1:0] cmd_group_in
);

  // ==========================================================================
  // Registered stimulus
  // ==========================================================================
  // The proof runs with multiclock on, because the units clock some flops
  // through clock gates. Every free input is taken at the rising clk edge,
  // so that it moves as a flop output would.
  logic                      rst_n;
  logic                      main_quiesce_ack;
  logic                      recovery_ack;
  logic [    NUM_CHAINS-1:0] main_scan_out;
  logic [    NUM_CHAINS-1:0] checker_scan_out;
  logic                      mismatch;
  logic                      selftest_busy;
  logic [   LIMIT_WIDTH-1:0] rollback_limit;
  logic [INTERVAL_WIDTH-1:0] ckpt_interval;
  logic [ TIMEOUT_WIDTH-1:0] quiesce_timeout;
  logic [ TIMEOUT_WIDTH-1:0] recovery_timeout;
  logic                      cmd_ckpt;
  logic                      cmd_selftest;
  logic                      cmd_inject;
  logic                      cmd_clear;
  logic [   GROUP_WIDTH-1:0] cmd_group;

  always_ff @(posedge clk) begin
    rst_n            <= rst_n_in;
    main_quiesce_ack <= main_quiesce_ack_in;
    recovery_ack     <= recovery_ack_in;
    main_scan_out    <= main_scan_out_in;
    checker_scan_out <= checker_scan_out_in;
    mismatch         <= mismatch_in;
    selftest_busy    <= selftest_busy_in;
    rollback_limit   <= rollback_limit_in;
    ckpt_interval    <= ckpt_interval_in;
    quiesce_timeout  <= quiesce_timeout_in;
    recovery_timeout <= recovery_timeout_in;
    cmd_ckpt         <= cmd_ckpt_in;
    cmd_selftest     <= cmd_selftest_in;
    cmd_inject       <= cmd_inject_in;
    cmd_clear        <= cmd_clear_in;
    cmd_group        <= cmd_group_in;
  end

  // ==========================================================================
  // Expected figures
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned POST        = (SE_SETTLE > 2) ? SE_SETTLE : 2;

  // cycles from the acknowledge (cycle a) to the commit (cycle c)
  localparam int unsigned CKPT_SPAN   = 4 * CHAIN_LENGTH + SE_SETTLE + POST + DELAY + 3;
  localparam int unsigned SPAN_WIDTH  = $clog2(CKPT_SPAN + 2);
  localparam int unsigned COUNT_WIDTH = $clog2(CHAIN_LENGTH + 2);
  // verilog_format: on

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_ls_line_if line_if ();
  mlb_ls_cmp_if #(.COMPARE_GROUPS(2)) cmp_if ();
  mlb_ls_shift_if shift_if ();
  mlb_ls_store_if store_if ();
  mlb_ls_reg_if reg_if ();

  logic                  soc_in;
  logic                  checker_in;
  logic                  main_out;
  logic                  main_clk;
  logic                  checker_clk;
  logic [NUM_CHAINS-1:0] main_scan_in;
  logic [NUM_CHAINS-1:0] checker_scan_in;
  logic                  recovery_req;
  logic                  fault_event;
  logic                  alarm_p;
  logic                  alarm_n;

  mlb_ls_out_if #(.NUM_OUTPUTS(1)) out_if ();

  assign soc_in                  = 1'b0;
  assign main_out                = 1'b0;
  assign cmp_if.mismatch         = mismatch;
  assign cmp_if.selftest_busy    = selftest_busy;
  assign reg_if.rollback_limit   = rollback_limit;
  assign reg_if.ckpt_interval    = ckpt_interval;
  assign reg_if.quiesce_timeout  = quiesce_timeout;
  assign reg_if.recovery_timeout = recovery_timeout;
  assign reg_if.cmd_ckpt         = cmd_ckpt;
  assign reg_if.cmd_selftest     = cmd_selftest;
  assign reg_if.cmd_inject       = cmd_inject;
  assign reg_if.cmd_clear        = cmd_clear;
  assign reg_if.cmd_group        = cmd_group;

  mlb_ls_stagger #(
    .NUM_INPUTS (1),
    .NUM_OUTPUTS(1),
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

  mlb_ls_occ #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH),
    .SE_SETTLE   (SE_SETTLE)
  ) u_occ (
    .clk        (clk),
    .rst_n      (rst_n),
    .line       (line_if.occ),
    .shift      (shift_if.occ),
    .main_clk   (main_clk),
    .checker_clk(checker_clk)
  );

  mlb_ls_scan #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH)
  ) u_scan (
    .clk             (clk),
    .rst_n           (rst_n),
    .main_scan_out   (main_scan_out),
    .checker_scan_out(checker_scan_out),
    .main_scan_in    (main_scan_in),
    .checker_scan_in (checker_scan_in),
    .shift           (shift_if.scan),
    .store           (store_if.scan)
  );

  mlb_ls_store #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH)
  ) u_store (
    .clk  (clk),
    .rst_n(rst_n),
    .shift(shift_if.store),
    .store(store_if.store)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // A reset comes first, and the stagger's line is full of reset values by
  // the end of it. The main core keeps its acknowledge high while its
  // quiesce request is high, as the quiesce rule asks.
  localparam int unsigned RESET_CYCLES = DELAY + 1;

  logic [2:0] reset_count = '0;
  logic       reset_seen;
  logic       ack_last;
  logic       request_last;

  assign reset_seen = (reset_count == 3'(RESET_CYCLES));

  always_ff @(posedge clk) begin
    ack_last     <= main_quiesce_ack;
    request_last <= line_if.quiesce_req;
    if (!reset_seen) begin
      reset_count <= reset_count + 1'b1;
    end
  end

  always_comb begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
    if (reset_seen && ack_last && request_last && line_if.quiesce_req) begin
      assume (main_quiesce_ack);
    end
  end

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  // span counts from the acknowledge cycle a of a checkpoint, and pulses
  // the shift pulses since the checkpoint or restore began.
  logic                   ckpt_ack;
  logic                   in_ckpt;
  logic                   in_restore;
  logic [ SPAN_WIDTH-1:0] span;
  logic [COUNT_WIDTH-1:0] pulses;
  logic                   commit_last = 1'b0;

  assign ckpt_ack   = (reg_if.state == ST_CKPT_QUIESCE) && main_quiesce_ack;
  assign in_ckpt    = reg_if.state inside {ST_CKPT_STOP, ST_CKPT_SHIFT};
  assign in_restore = (reg_if.state == ST_RB_RESTORE);

  always_ff @(posedge clk) begin
    commit_last <= reset_seen && shift_if.commit;
    if (ckpt_ack) begin
      span <= SPAN_WIDTH'(1);
    end else if (in_ckpt && span != '1) begin
      span <= span + 1'b1;
    end
    if (!(in_ckpt || in_restore)) begin
      pulses <= '0;
    end else if (shift_if.pulse) begin
      pulses <= pulses + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (reset_seen) begin
      pulse_pair_stopped : assert (!shift_if.pulse || (!line_if.run && !line_if.checker_run));

      scan_enable_pair_stopped :
      assert (!shift_if.scan_en || (!line_if.run && !line_if.checker_run));

      pulse_in_shift_state :
      assert (!shift_if.pulse || reg_if.state inside {ST_CKPT_SHIFT, ST_RB_RESTORE});

      checkpoint_pulse_count : assert (!shift_if.commit || pulses == COUNT_WIDTH'(CHAIN_LENGTH));

      checkpoint_time : assert (!shift_if.commit || span == SPAN_WIDTH'(CKPT_SPAN));

      restore_pulse_count :
      assert (!(in_restore && shift_if.done) || pulses == COUNT_WIDTH'(CHAIN_LENGTH));
    end
    if (commit_last) begin
      resume_after_commit : assert (line_if.run && reg_if.state == ST_RUN);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (reset_seen && rst_n) begin
      cover_commit : cover (shift_if.commit);
      cover_restore : cover (in_restore && shift_if.done);
    end
  end

endmodule
