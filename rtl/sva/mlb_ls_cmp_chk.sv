// ============================================================================
// mlb_ls_cmp_chk.sv : compare, self-test and output isolation assertions
// ============================================================================

module mlb_ls_cmp_chk
  import mlb_ls_pkg::*;
#(
  parameter int unsigned                   NUM_OUTPUTS    = 64,
  parameter int unsigned                   COMPARE_GROUPS = 8,
  parameter logic        [NUM_OUTPUTS-1:0] SAFE_OUT       = '0
) (
  input logic clk,
  input logic rst_n,

  // compared values and the output
  input logic [NUM_OUTPUTS-1:0] main_out,
  input logic [NUM_OUTPUTS-1:0] delayed_out,
  input logic                   delayed_ack,
  input logic [NUM_OUTPUTS-1:0] checker_out,
  input logic                   checker_quiesce_ack,
  input logic [NUM_OUTPUTS-1:0] soc_out,
  input logic [NUM_OUTPUTS-1:0] hold,

  // sequencer side
  input logic                   compare_on,
  input logic                   isolate,
  input logic                   safe_load,
  input logic                   selftest_start,
  input logic                   inject,
  input logic [GROUP_WIDTH-1:0] inject_group,
  input logic                   abort,

  // compare side
  input logic                      mismatch,
  input logic [COMPARE_GROUPS-1:0] groups,
  input logic                      selftest_busy,
  input logic                      selftest_done,
  input logic                      selftest_fail,
  input logic [COMPARE_GROUPS-1:0] selftest_result
);

  localparam int unsigned STEP_WIDTH = $clog2(COMPARE_GROUPS + 2);
  localparam logic [STEP_WIDTH-1:0] LAST_STEP = STEP_WIDTH'(COMPARE_GROUPS + 1);

  // ==========================================================================
  // Arming
  // ==========================================================================
  // In simulation the synchronized reset and every flop start from random
  // values. The checks wait for three reset edges in a row.
  logic [1:0] reset_held = '0;
  logic       armed = 1'b0;
  logic       checking;
  logic       suspended;

  always_ff @(posedge clk) begin
    reset_held <= {reset_held[0], !rst_n};
    if (!rst_n && (&reset_held)) begin
      armed <= 1'b1;
    end
  end

  // A testbench that forces the compare vector forces suspended high for
  // those cycles, which holds off this checker's compare checks alone.
  // $assertoff cannot do it, because Verilator ignores its scope.
  assign suspended = 1'b0;
  assign checking  = rst_n && armed && !suspended;

  // ==========================================================================
  // Reference compare
  // ==========================================================================
  // step is 0 when no self-test runs, g + 1 while group g is flipped and
  // COMPARE_GROUPS + 1 in the last cycle, when group G - 1 shows.
  logic [    STEP_WIDTH-1:0] step;
  logic                      inject_seen;
  logic [   GROUP_WIDTH-1:0] inject_seen_group;
  logic [COMPARE_GROUPS-1:0] walk_flips;
  logic [COMPARE_GROUPS-1:0] flips;
  logic [COMPARE_GROUPS-1:0] flip_mark;
  logic [COMPARE_GROUPS-1:0] expected;
  logic [COMPARE_GROUPS-1:0] recorded;
  logic [COMPARE_GROUPS-1:0] fired;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      step <= '0;
    end else if (selftest_start) begin
      step <= STEP_WIDTH'(1);
    end else if (step != '0 && step != LAST_STEP) begin
      step <= step + 1'b1;
    end else begin
      step <= '0;
    end

    inject_seen       <= inject && rst_n;
    inject_seen_group <= inject_group;

    // A rollback entry drops the self-test with the mark of its last flip.
    // That flip still sets its group bit one cycle later, when the state
    // has left RUN and mismatch starts nothing.
    if (!rst_n || abort) begin
      flip_mark <= '0;
    end else begin
      flip_mark <= walk_flips;
    end

    for (int g = 0; g < COMPARE_GROUPS; g++) begin
      if (step == STEP_WIDTH'(g + 2)) begin
        recorded[g] <= groups[g];
      end
    end
  end

  // an injected flip is a real mismatch, so only the walk is marked
  always_comb begin
    for (int g = 0; g < COMPARE_GROUPS; g++) begin
      walk_flips[g] = (step == STEP_WIDTH'(g + 1));
      flips[g]      = walk_flips[g] || (inject_seen && (int'(inject_seen_group) == g));
    end
  end

  // group g starts at output floor(g x NUM_OUTPUTS / COMPARE_GROUPS)
  always_comb begin
    int unsigned first;
    int unsigned next;
    expected = '0;
    for (int g = 0; g < COMPARE_GROUPS; g++) begin
      first = g * NUM_OUTPUTS / COMPARE_GROUPS;
      next  = (g + 1) * NUM_OUTPUTS / COMPARE_GROUPS;
      for (int unsigned i = first; i < next; i++) begin
        expected[g] |= (delayed_out[i] ^ checker_out[i]) ^ (flips[g] && i == first);
      end
    end
    expected[COMPARE_GROUPS-1] |= delayed_ack ^ checker_quiesce_ack;
  end

  always_comb begin
    fired                   = recorded;
    fired[COMPARE_GROUPS-1] = groups[COMPARE_GROUPS-1];
  end

  // ==========================================================================
  // Group register and mismatch
  // ==========================================================================
  groups_follow_compare :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n && compare_on
  ) |-> groups == $past(
      expected
  ));

  groups_clear_when_masked :
  assert property (@(posedge clk) disable iff (!armed) !$past(
      rst_n && compare_on
  ) |-> groups == '0);

  mismatch_excludes_flip :
  assert property (@(posedge clk) disable iff (!checking) mismatch == |(groups & ~flip_mark));

  // ==========================================================================
  // Self-test
  // ==========================================================================
  selftest_busy_walk :
  assert property (@(posedge clk) disable iff (!checking) selftest_busy == (step != '0));

  selftest_done_last :
  assert property (@(posedge clk) disable iff (!checking)
    selftest_done == ((step == LAST_STEP) && !abort));

  selftest_fail_value :
  assert property (@(posedge clk) disable iff (!checking)
    selftest_done |-> selftest_fail == !(&fired));

  selftest_result_loaded :
  assert property (@(posedge clk) disable iff (!checking)
    selftest_done |=> selftest_result == $past(
      fired
  ));

  selftest_result_kept :
  assert property (@(posedge clk) disable iff (!checking) !selftest_done |=> $stable(
      selftest_result
  ));

  selftest_result_reset :
  assert property (@(posedge clk) disable iff (!armed) $past(!rst_n) |-> selftest_result == '0);

  // ==========================================================================
  // Output multiplexer and hold register
  // ==========================================================================
  logic safe_held;

  // set when SAFE_OUT is loaded, cleared when isolation ends
  always_ff @(posedge clk) begin
    if (!rst_n || safe_load) begin
      safe_held <= 1'b1;
    end else if (!isolate) begin
      safe_held <= 1'b0;
    end
  end

  soc_out_main_or_hold :
  assert property (@(posedge clk) disable iff (!armed) soc_out == (isolate ? hold : main_out));

  hold_follows_main :
  assert property (@(posedge clk) disable iff (!checking) !isolate && !safe_load |=> hold == $past(
      main_out
  ));

  hold_kept_isolated :
  assert property (@(posedge clk) disable iff (!checking) isolate && !safe_load |=> $stable(hold));

  hold_safe_loaded :
  assert property (@(posedge clk) disable iff (!armed) $past(
      !rst_n || safe_load
  ) |-> hold == SAFE_OUT);

  soc_out_safe_from_isolation :
  assert property (@(posedge clk) disable iff (!armed)
    safe_held && isolate |-> soc_out == SAFE_OUT);

  soc_out_safe_after_entry :
  assert property (@(posedge clk) disable iff (!checking) safe_load |=> soc_out == SAFE_OUT);

endmodule

bind mlb_ls_cmp mlb_ls_cmp_chk #(
  .NUM_OUTPUTS   (NUM_OUTPUTS),
  .COMPARE_GROUPS(COMPARE_GROUPS),
  .SAFE_OUT      (SAFE_OUT)
) u_mlb_ls_cmp_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .main_out           (main_out),
  .delayed_out        (outs.main_out),
  .delayed_ack        (outs.main_ack),
  .checker_out        (checker_out),
  .checker_quiesce_ack(checker_quiesce_ack),
  .soc_out            (soc_out),
  .hold               (hold),
  .compare_on         (cmp.compare_on),
  .isolate            (cmp.isolate),
  .safe_load          (cmp.safe_load),
  .selftest_start     (cmp.selftest_start),
  .inject             (cmp.inject),
  .inject_group       (cmp.inject_group),
  .abort              (cmp.abort),
  .mismatch           (cmp.mismatch),
  .groups             (cmp.groups),
  .selftest_busy      (cmp.selftest_busy),
  .selftest_done      (cmp.selftest_done),
  .selftest_fail      (cmp.selftest_fail),
  .selftest_result    (cmp.selftest_result)
);
