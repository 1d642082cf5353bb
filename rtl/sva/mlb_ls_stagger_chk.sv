// ============================================================================
// mlb_ls_stagger_chk.sv : stagger invariant assertions
// ============================================================================

module mlb_ls_stagger_chk #(
  parameter int unsigned NUM_INPUTS  = 64,
  parameter int unsigned NUM_OUTPUTS = 64,
  parameter int unsigned DELAY       = 2
) (
  input logic clk,
  input logic rst_n,

  // main side
  input logic [ NUM_INPUTS-1:0] soc_in,
  input logic [NUM_OUTPUTS-1:0] main_out,
  input logic                   main_quiesce_ack,
  input logic                   run,
  input logic                   core_rst_n,
  input logic                   quiesce_req,

  // checker side and the delayed main outputs
  input logic [ NUM_INPUTS-1:0] checker_in,
  input logic                   checker_run,
  input logic                   checker_rst_n,
  input logic                   checker_quiesce_req,
  input logic                   pair_stopped,
  input logic [NUM_OUTPUTS-1:0] delayed_out,
  input logic                   delayed_ack
);

  localparam int unsigned FILL_WIDTH = $clog2(DELAY + 1);
  localparam logic [FILL_WIDTH-1:0] FILLED = FILL_WIDTH'(DELAY);

  // ==========================================================================
  // Arming
  // ==========================================================================
  // The line has no reset and advances in reset, so the checks start DELAY
  // edges after three reset edges in a row, from declared zeros, because
  // simulation may start every flop from a random value.
  logic [           1:0] reset_held = '0;
  logic [FILL_WIDTH-1:0] armed = '0;
  logic                  checking;

  always_ff @(posedge clk) begin
    reset_held <= {reset_held[0], !rst_n};
    if (armed != '0 && armed != FILLED) begin
      armed <= armed + 1'b1;
    end else if (armed == '0 && !rst_n && (&reset_held)) begin
      armed <= FILL_WIDTH'(1);
    end
  end

  assign checking = (armed == FILLED);

  // ==========================================================================
  // Stopped pair
  // ==========================================================================
  // run_low counts the cycles before this one with run low, up to DELAY.
  // It needs no reset, because a count that starts at DELAY or above
  // after a run that stayed low from time zero is still right.
  logic [FILL_WIDTH-1:0] run_low;

  always_ff @(posedge clk) begin
    if (run) begin
      run_low <= '0;
    end else if (run_low < FILLED) begin
      run_low <= run_low + 1'b1;
    end
  end

  // ==========================================================================
  // Checker line
  // ==========================================================================
  checker_inputs_delayed :
  assert property (@(posedge clk) disable iff (!checking) checker_in == $past(soc_in, DELAY));

  checker_run_delayed :
  assert property (@(posedge clk) disable iff (!checking) checker_run == $past(run, DELAY));

  checker_reset_delayed :
  assert property (@(posedge clk) disable iff (!checking) checker_rst_n == $past(
      core_rst_n, DELAY
  ));

  checker_quiesce_delayed :
  assert property (@(posedge clk) disable iff (!checking) checker_quiesce_req == $past(
      quiesce_req, DELAY
  ));

  pair_stopped_after_line :
  assert property (@(posedge clk) disable iff (!checking)
    pair_stopped == (!run && (run_low >= FILLED)));

  pair_stopped_both_low :
  assert property (@(posedge clk) disable iff (!checking) pair_stopped |-> !run && !checker_run);

  // ==========================================================================
  // Main output line
  // ==========================================================================
  main_outputs_delayed :
  assert property (@(posedge clk) disable iff (!checking) delayed_out == $past(main_out, DELAY));

  main_ack_delayed :
  assert property (@(posedge clk) disable iff (!checking) delayed_ack == $past(
      main_quiesce_ack, DELAY
  ));

endmodule

bind mlb_ls_stagger mlb_ls_stagger_chk #(
  .NUM_INPUTS (NUM_INPUTS),
  .NUM_OUTPUTS(NUM_OUTPUTS),
  .DELAY      (DELAY)
) u_mlb_ls_stagger_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .soc_in             (soc_in),
  .main_out           (main_out),
  .main_quiesce_ack   (main_quiesce_ack),
  .run                (line.run),
  .core_rst_n         (line.core_rst_n),
  .quiesce_req        (line.quiesce_req),
  .checker_in         (checker_in),
  .checker_run        (line.checker_run),
  .checker_rst_n      (line.checker_rst_n),
  .checker_quiesce_req(line.checker_quiesce_req),
  .pair_stopped       (line.pair_stopped),
  .delayed_out        (outs.main_out),
  .delayed_ack        (outs.main_ack)
);
