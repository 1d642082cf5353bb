// ============================================================================
// mlb_ls_cmp_formal.sv : output multiplexer and hold register proof harness
// ============================================================================

module mlb_ls_cmp_formal
  import mlb_ls_pkg::*;
#(
  parameter int unsigned                   NUM_OUTPUTS    = 4,
  parameter int unsigned                   COMPARE_GROUPS = 2,
  parameter logic        [NUM_OUTPUTS-1:0] SAFE_OUT       = 4'b0110
) (
  input logic clk,
  input logic rst_n,

  // cores, free
  input logic [NUM_OUTPUTS-1:0] main_out,
  input logic [NUM_OUTPUTS-1:0] main_out_delayed,
  input logic                   main_ack_delayed,
  input logic [NUM_OUTPUTS-1:0] checker_out,
  input logic                   checker_quiesce_ack,

  // sequencer, free
  input logic                   compare_on,
  input logic                   isolate,
  input logic                   safe_load,
  input logic                   selftest_start,
  input logic                   inject,
  input logic [GROUP_WIDTH-1:0] inject_group,
  input logic                   abort
);

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_ls_out_if #(.NUM_OUTPUTS(NUM_OUTPUTS)) out_if ();
  mlb_ls_cmp_if #(.COMPARE_GROUPS(COMPARE_GROUPS)) cmp_if ();

  logic [NUM_OUTPUTS-1:0] soc_out;

  assign out_if.main_out       = main_out_delayed;
  assign out_if.main_ack       = main_ack_delayed;
  assign cmp_if.compare_on     = compare_on;
  assign cmp_if.isolate        = isolate;
  assign cmp_if.safe_load      = safe_load;
  assign cmp_if.selftest_start = selftest_start;
  assign cmp_if.inject         = inject;
  assign cmp_if.inject_group   = inject_group;
  assign cmp_if.abort          = abort;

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

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // The hold register has no reset of its own, so the properties start
  // after the first reset edge. safe is high from the cycle after a safe
  // load or a reset edge for as long as isolate stays high.
  logic                   reset_seen = 1'b0;
  logic                   isolate_last;
  logic                   load_last;
  logic                   safe;
  logic [NUM_OUTPUTS-1:0] main_last;
  logic [NUM_OUTPUTS-1:0] soc_last;

  always_ff @(posedge clk) begin
    isolate_last <= isolate;
    load_last    <= safe_load || !rst_n;
    safe         <= safe_load || !rst_n || (safe && isolate);
    main_last    <= main_out;
    soc_last     <= soc_out;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (reset_seen) begin
      output_select : assert (soc_out == (isolate ? u_cmp.hold : main_out));

      main_when_open : assert (isolate || soc_out == main_out);

      safe_from_isolation : assert (!(safe && isolate) || soc_out == SAFE_OUT);

      hold_keeps_value : assert (!(isolate && isolate_last && !load_last) || soc_out == soc_last);

      hold_takes_last_main :
      assert (!(isolate && !isolate_last && !load_last) || soc_out == main_last);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (reset_seen && rst_n) begin
      cover_safe_held : cover (safe && isolate && isolate_last && !load_last);
      cover_main_held : cover (!safe && isolate && isolate_last && soc_out != SAFE_OUT);
      cover_reopened : cover (!isolate && isolate_last && soc_out != soc_last);
    end
  end

endmodule
