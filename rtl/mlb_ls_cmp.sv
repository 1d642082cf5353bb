// ============================================================================
// mlb_ls_cmp.sv : output compare, self-test and hold register
// ============================================================================

module mlb_ls_cmp
  import mlb_ls_pkg::*;
#(
  parameter int unsigned                   NUM_OUTPUTS    = 64,
  parameter int unsigned                   COMPARE_GROUPS = 8,
  parameter logic        [NUM_OUTPUTS-1:0] SAFE_OUT       = '0
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic             [NUM_OUTPUTS-1:0] main_out,
  input  logic             [NUM_OUTPUTS-1:0] checker_out,
  input  logic                               checker_quiesce_ack,
  output logic             [NUM_OUTPUTS-1:0] soc_out,
         mlb_ls_out_if.cmp                   outs,
         mlb_ls_cmp_if.cmp                   cmp
);

  // ==========================================================================
  // Groups
  // ==========================================================================
  // The compared vector carries the quiesce acknowledge above the outputs,
  // as one more bit of the last group.
  localparam int unsigned COMPARED_BITS = NUM_OUTPUTS + 1;
  localparam int unsigned INDEX_WIDTH = (COMPARE_GROUPS > 1) ? $clog2(COMPARE_GROUPS) : 1;

  typedef logic [COMPARED_BITS-1:0] compared_t;

  function automatic int unsigned group_first(int unsigned group);
    return group * NUM_OUTPUTS / COMPARE_GROUPS;
  endfunction

  function automatic compared_t group_bits(int unsigned group);
    compared_t bits = '0;
    for (int unsigned i = group_first(group); i < group_first(group + 1); i++) begin
      bits[i] = 1'b1;
    end
    if (group == COMPARE_GROUPS - 1) begin
      bits[NUM_OUTPUTS] = 1'b1;
    end
    return bits;
  endfunction

  function automatic compared_t flip_bit(int unsigned group);
    return compared_t'(1) << group_first(group);
  endfunction

  // ==========================================================================
  // Self-test walker and injection
  // ==========================================================================
  // walk[g] flips group g in this cycle, so walk[g + 1] marks the group bit
  // that shows that flip and is no mismatch. walk[COMPARE_GROUPS] is the
  // last cycle of a self-test.
  logic [  COMPARE_GROUPS:0] walk;
  logic                      inject_flip;
  logic [   INDEX_WIDTH-1:0] inject_index;
  logic [COMPARE_GROUPS-1:0] flip;
  logic                      unused_group_bits;

  always_ff @(posedge clk) begin
    if (!rst_n || cmp.abort) begin
      walk <= '0;
    end else begin
      walk <= {walk[COMPARE_GROUPS-1:0], cmp.selftest_start};
    end
  end

  always_ff @(posedge clk) begin
    inject_flip  <= cmp.inject && rst_n;
    inject_index <= cmp.inject_group[INDEX_WIDTH-1:0];
  end

  // the register file refuses an INJECT group above the last one
  assign unused_group_bits = ^cmp.inject_group;

  always_comb begin
    for (int g = 0; g < COMPARE_GROUPS; g++) begin
      flip[g] = walk[g] || (inject_flip && (inject_index == INDEX_WIDTH'(g)));
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  logic [ COMPARED_BITS-1:0] difference;
  logic [COMPARE_GROUPS-1:0] group_diff;

  always_comb begin
    difference = {outs.main_ack ^ checker_quiesce_ack, outs.main_out ^ checker_out};
    for (int g = 0; g < COMPARE_GROUPS; g++) begin
      difference ^= flip[g] ? flip_bit(g) : '0;
    end
  end

  always_comb begin
    for (int g = 0; g < COMPARE_GROUPS; g++) begin
      group_diff[g] = |(difference & group_bits(g));
    end
  end

  always_ff @(posedge clk) begin
    cmp.groups <= group_diff & {COMPARE_GROUPS{cmp.compare_on && rst_n}};
  end

  assign cmp.mismatch = |(cmp.groups & ~walk[COMPARE_GROUPS:1]);

  // ==========================================================================
  // Self-test result
  // ==========================================================================
  // A self-test flip shows in the group register one cycle later, so the bit
  // under the walker's mark is shifted down one place per cycle. In the last
  // cycle fired holds group g at bit g.
  logic [COMPARE_GROUPS-1:0] fired;
  logic                      flip_seen;
  logic                      result_clk;

  assign flip_seen = |(cmp.groups & walk[COMPARE_GROUPS:1]);

  if (COMPARE_GROUPS > 1) begin : g_capture
    logic [COMPARE_GROUPS-2:0] captured;

    always_ff @(posedge clk) begin
      captured <= (COMPARE_GROUPS - 1)'({flip_seen, captured} >> 1);
    end

    assign fired = {flip_seen, captured};
  end else begin : g_single
    assign fired = flip_seen;
  end

  assign cmp.selftest_busy = |walk;
  assign cmp.selftest_done = walk[COMPARE_GROUPS] && !cmp.abort;
  assign cmp.selftest_fail = !(&fired);

  // The result changes only at the end of a self-test, so a gated clock
  // replaces the hold mux. The gate stays open in reset for the load.
  mlb_clock_gate u_result_gate (
    .clk_i   (clk),
    .enable_i(cmp.selftest_done || !rst_n),
    .clk_o   (result_clk)
  );

  always_ff @(posedge result_clk) begin
    cmp.selftest_result <= rst_n ? fired : '0;
  end

  // ==========================================================================
  // Hold register and output multiplexer
  // ==========================================================================
  // The register takes soc_out in every cycle and SAFE_OUT is applied
  // behind it, so the output gate alone does the load, the keep and the
  // safe load. hold is the value that isolation shows.
  logic [NUM_OUTPUTS-1:0] last_out;
  logic [NUM_OUTPUTS-1:0] hold;
  logic                   safe;

  always_ff @(posedge clk) begin
    safe     <= cmp.safe_load || !rst_n || (safe && cmp.isolate);
    last_out <= soc_out;
  end

  assign hold    = safe ? SAFE_OUT : last_out;
  assign soc_out = cmp.isolate ? hold : main_out;

endmodule
