// ============================================================================
// mlb_ls_stagger.sv : checker input line and main output line
// ============================================================================

module mlb_ls_stagger #(
  parameter int unsigned NUM_INPUTS  = 64,
  parameter int unsigned NUM_OUTPUTS = 64,
  parameter int unsigned DELAY       = 2
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                  [ NUM_INPUTS-1:0] soc_in,
  input  logic                  [NUM_OUTPUTS-1:0] main_out,
  input  logic                                    main_quiesce_ack,
  output logic                  [ NUM_INPUTS-1:0] checker_in,
         mlb_ls_line_if.stagger                   line,
         mlb_ls_out_if.stagger                    outs
);

  // ==========================================================================
  // Checker controls
  // ==========================================================================
  // Stage 0 holds the value of the previous cycle and stage DELAY - 1 the
  // value of DELAY cycles before.
  logic [DELAY-1:0] run_stage;
  logic [DELAY-1:0] reset_stage;
  logic [DELAY-1:0] quiesce_stage;
  logic             unused_reset;

  // No reset on the stages, because the line must advance in reset too. The
  // sequencer's reset values fill it within DELAY cycles of any reset, so
  // the checker enters reset DELAY cycles after the main core.
  always_ff @(posedge clk) begin
    run_stage     <= DELAY'({run_stage, line.run});
    reset_stage   <= DELAY'({reset_stage, line.core_rst_n});
    quiesce_stage <= DELAY'({quiesce_stage, line.quiesce_req});
  end

  assign line.checker_run         = run_stage[DELAY-1];
  assign line.checker_rst_n       = reset_stage[DELAY-1];
  assign line.checker_quiesce_req = quiesce_stage[DELAY-1];
  assign line.pair_stopped        = !(line.run || (|run_stage));

  assign unused_reset             = rst_n;

  // ==========================================================================
  // Data lines
  // ==========================================================================
  // The last stage drives the ports directly, so synthesis keeps no wide
  // pass-through net that it would have to buffer.
  if (DELAY > 1) begin : g_lines
    logic [DELAY-2:0][ NUM_INPUTS-1:0] input_stage;
    logic [DELAY-2:0][NUM_OUTPUTS-1:0] output_stage;
    logic [DELAY-2:0]                  ack_stage;

    always_ff @(posedge clk) begin
      {checker_in, input_stage}     <= {input_stage, soc_in};
      {outs.main_out, output_stage} <= {output_stage, main_out};
      {outs.main_ack, ack_stage}    <= {ack_stage, main_quiesce_ack};
    end
  end else begin : g_single_stage
    always_ff @(posedge clk) begin
      checker_in    <= soc_in;
      outs.main_out <= main_out;
      outs.main_ack <= main_quiesce_ack;
    end
  end

endmodule
