// ============================================================================
// mlb_wbr_chk.sv : boundary register and functional path checks
// ============================================================================

module mlb_wbr_chk #(
  parameter int unsigned                    NUM_FUNC_IN  = 32,
  parameter int unsigned                    NUM_FUNC_OUT = 32,
  parameter logic        [NUM_FUNC_OUT-1:0] SAFE_OUT     = '0
) (
  input logic                                wrck,
  input logic                                isolate,
  input logic                                safe,
  input logic                                extest_in,
  input logic                                extest_out,
  input logic                                wbr_update,
  input logic [             NUM_FUNC_IN-1:0] run_bits,
  input logic [             NUM_FUNC_IN-1:0] soc_func_in,
  input logic [             NUM_FUNC_IN-1:0] core_func_in,
  input logic [            NUM_FUNC_OUT-1:0] core_func_out,
  input logic [            NUM_FUNC_OUT-1:0] soc_func_out,
  input logic [NUM_FUNC_IN+NUM_FUNC_OUT-1:0] update_q
);

  logic transparent;

  assign transparent = !isolate && !safe && !extest_in && !extest_out;

  // WRCK may first run long after power-up. Properties that look at past
  // values wait for two WRCK edges, because before them the sampled history
  // is the random initial state. The count is simulation-only state.
  int unsigned wrck_edges;

  initial begin
    wrck_edges = 0;
  end

  always @(posedge wrck) begin
    if (wrck_edges < 2) begin
      wrck_edges <= wrck_edges + 1;
    end
  end

  default clocking @(posedge wrck);
  endclocking

  default disable iff (wrck_edges < 2);

  // ==========================================================================
  // Functional path
  // ==========================================================================
  // checked in both WRCK phases to cover the update window
  mlb_wbr_transparent_rise :
  assert property (transparent |-> core_func_in == soc_func_in && soc_func_out == core_func_out);

  mlb_wbr_transparent_fall :
  assert property (@(negedge wrck) transparent |->
    core_func_in == soc_func_in && soc_func_out == core_func_out);

  mlb_wbr_isolate_first :
  assert property (isolate |-> core_func_in == run_bits && soc_func_out == SAFE_OUT);

  mlb_wbr_outputs_safe :
  assert property (safe |-> soc_func_out == SAFE_OUT);

  mlb_wbr_extest_out_from_update_rise :
  assert property (extest_out && !isolate && !safe |->
    soc_func_out == update_q[NUM_FUNC_IN+NUM_FUNC_OUT-1:NUM_FUNC_IN]);

  mlb_wbr_extest_out_from_update_fall :
  assert property (@(negedge wrck) extest_out && !isolate && !safe |->
    soc_func_out == update_q[NUM_FUNC_IN+NUM_FUNC_OUT-1:NUM_FUNC_IN]);

  // ==========================================================================
  // Update stage
  // ==========================================================================
  mlb_wbr_update_holds :
  assert property (!wbr_update |=> $stable(update_q));

  // update stage closed in the low phase
  logic [NUM_FUNC_IN+NUM_FUNC_OUT-1:0] update_at_fall;

  always_ff @(negedge wrck) begin
    update_at_fall <= update_q;
  end

  mlb_wbr_update_closed_low :
  assert property (##1 update_q == update_at_fall);

  mlb_wbr_extest_in_holds :
  assert property (
    extest_in && !isolate && !safe && !wbr_update ##1 extest_in && !isolate && !safe
      |-> $stable(
      core_func_in
  ));

  mlb_wbr_extest_out_holds :
  assert property (
    extest_out && !isolate && !safe && !wbr_update ##1 extest_out && !isolate && !safe
      |-> $stable(
      soc_func_out
  ));

endmodule

bind mlb_wbr mlb_wbr_chk #(
  .NUM_FUNC_IN (NUM_FUNC_IN),
  .NUM_FUNC_OUT(NUM_FUNC_OUT),
  .SAFE_OUT    (SAFE_OUT)
) u_mlb_wbr_chk (
  .wrck         (wrck),
  .isolate      (wrap.isolate),
  .safe         (wrap.safe),
  .extest_in    (wrap.extest_in),
  .extest_out   (wrap.extest_out),
  .wbr_update   (wrap.wbr_update),
  .run_bits     (wrap.run_bits),
  .soc_func_in  (soc_func_in),
  .core_func_in (core_func_in),
  .core_func_out(core_func_out),
  .soc_func_out (soc_func_out),
  .update_q     (update_q)
);
