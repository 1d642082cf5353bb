// ============================================================================
// mlb_ls_stagger_formal.sv : checker delay line proof harness
// ============================================================================

module mlb_ls_stagger_formal #(
  parameter int unsigned NUM_INPUTS  = 2,
  parameter int unsigned NUM_OUTPUTS = 2,
  parameter int unsigned DELAY       = 2
) (
  input logic clk,
  input logic rst_n,

  // sequencer controls of the main core, free
  input logic run,
  input logic core_rst_n,
  input logic quiesce_req,

  // SoC and main core, free
  input logic [ NUM_INPUTS-1:0] soc_in,
  input logic [NUM_OUTPUTS-1:0] main_out,
  input logic                   main_quiesce_ack
);

  localparam int unsigned AGE_WIDTH = 2;

  localparam logic [AGE_WIDTH-1:0] AGE_FULL = AGE_WIDTH'(DELAY);

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_ls_line_if line_if ();
  mlb_ls_out_if #(.NUM_OUTPUTS(NUM_OUTPUTS)) out_if ();

  logic [NUM_INPUTS-1:0] checker_in;

  assign line_if.run         = run;
  assign line_if.core_rst_n  = core_rst_n;
  assign line_if.quiesce_req = quiesce_req;

  mlb_ls_stagger #(
    .NUM_INPUTS (NUM_INPUTS),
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

  // ==========================================================================
  // Reference history
  // ==========================================================================
  // Entry j holds the value of j + 1 cycles before, and age counts the
  // cycles with history up to DELAY. The line is checked in every cycle,
  // reset included, so rst_n stays free.
  logic [AGE_WIDTH-1:0]                  age = '0;

  logic [    DELAY-1:0]                  run_past;
  logic [    DELAY-1:0]                  reset_past;
  logic [    DELAY-1:0]                  quiesce_past;
  logic [    DELAY-1:0][ NUM_INPUTS-1:0] input_past;
  logic [    DELAY-1:0][NUM_OUTPUTS-1:0] output_past;
  logic [    DELAY-1:0]                  ack_past;

  always_ff @(posedge clk) begin
    age             <= (age == AGE_FULL) ? age : age + 1'b1;

    run_past[0]     <= run;
    reset_past[0]   <= core_rst_n;
    quiesce_past[0] <= quiesce_req;
    input_past[0]   <= soc_in;
    output_past[0]  <= main_out;
    ack_past[0]     <= main_quiesce_ack;
    for (int j = 1; j < DELAY; j++) begin
      run_past[j]     <= run_past[j-1];
      reset_past[j]   <= reset_past[j-1];
      quiesce_past[j] <= quiesce_past[j-1];
      input_past[j]   <= input_past[j-1];
      output_past[j]  <= output_past[j-1];
      ack_past[j]     <= ack_past[j-1];
    end
  end

  // neither core's run enable is high in this cycle
  logic expected_stopped;

  assign expected_stopped = !(run || (|run_past));

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (age == AGE_FULL) begin
      checker_inputs_delayed : assert (checker_in == input_past[DELAY-1]);

      main_outputs_delayed : assert (out_if.main_out == output_past[DELAY-1]);

      main_ack_delayed : assert (out_if.main_ack == ack_past[DELAY-1]);

      checker_run_delayed : assert (line_if.checker_run == run_past[DELAY-1]);

      checker_reset_delayed : assert (line_if.checker_rst_n == reset_past[DELAY-1]);

      checker_quiesce_delayed : assert (line_if.checker_quiesce_req == quiesce_past[DELAY-1]);

      pair_stopped_window : assert (line_if.pair_stopped == expected_stopped);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (age == AGE_FULL) begin
      cover_checker_stops : cover (!line_if.checker_run && line_if.checker_rst_n);
      cover_pair_stopped : cover (line_if.pair_stopped);
      cover_checker_quiesced : cover (line_if.checker_quiesce_req && !quiesce_req);
      cover_checker_in_reset : cover (!line_if.checker_rst_n && core_rst_n);
    end
  end

endmodule
