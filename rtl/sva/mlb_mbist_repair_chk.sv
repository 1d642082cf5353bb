// ============================================================================
// mlb_mbist_repair_chk.sv : repair register and chain assertions
// ============================================================================

module mlb_mbist_repair_chk
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS    = 2,
  parameter int unsigned MEM_BITS    = 36,
  parameter int unsigned CHAIN_BITS  = 72,
  parameter int unsigned CHAIN_SLOTS = 72
) (
  input logic clk,
  input logic rst_n,

  // stages
  input logic [CHAIN_SLOTS-1:0] staging,
  input logic [CHAIN_SLOTS-1:0] active,

  // chain
  input logic repair_shift,
  input logic repair_si,
  input logic repair_so,

  // register file
  input logic shifting,
  input logic bist_active,
  input logic write,
  input logic cols_selected,
  input logic wdata_valid,
  input logic apply,

  // analysis
  input logic                       load,
  input logic                       clear,
  input logic [MEM_INDEX_WIDTH-1:0] mem
);

  // ==========================================================================
  // Arming
  // ==========================================================================
  // The checker arms after two reset edges in a row, from declared zeros.
  // In simulation the synchronized reset and every flop start from random
  // values, and a spurious first edge can reach some flops only.
  logic reset_held = 1'b0;
  logic armed = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held) begin
      armed <= 1'b1;
    end
  end

  assign checking = rst_n && armed;

  // ==========================================================================
  // Register access
  // ==========================================================================
  shifting_is_shift :
  assert property (@(posedge clk) disable iff (!checking) shifting == repair_shift);

  rows_always_valid :
  assert property (@(posedge clk) disable iff (!checking) !cols_selected |-> wdata_valid);

  reset_clears_stages :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |=> staging == '0 && active == '0);

  // ==========================================================================
  // Active stage
  // ==========================================================================
  // The repair ports change only on an update, never from a shift or a write.
  active_only_on_update :
  assert property (@(posedge clk) disable iff (!checking) !apply && !load && !clear |=> $stable(
      active
  ));

  apply_copies_staging :
  assert property (@(posedge clk) disable iff (!checking) apply && !load && !clear |=> active == $past(
      staging
  ));

  if (CHAIN_BITS > 0) begin : g_chain
    // ========================================================================
    // Chain
    // ========================================================================
    so_is_chain_head :
    assert property (@(posedge clk) disable iff (!checking) repair_so == staging[0]);

    chain_shifts :
    assert property (@(posedge clk) disable iff (!checking)
      repair_shift && !bist_active && !write && !load && !clear |=>
        staging == {$past(
        repair_si
    ), $past(
        staging[CHAIN_SLOTS-1:1]
    )});

    chain_holds_during_bist :
    assert property (@(posedge clk) disable iff (!checking)
      bist_active && !write && !load && !clear |=> $stable(
        staging
    ));

    // ========================================================================
    // Analysis updates
    // ========================================================================
    load_sets_both_stages :
    assert property (@(posedge clk) disable iff (!checking)
      load && !clear && 32'(mem) < NUM_MEMS |=>
        active[$past(
        mem
    )*MEM_BITS+:MEM_BITS] == staging[$past(
        mem
    )*MEM_BITS+:MEM_BITS]);

    clear_empties_both_stages :
    assert property (@(posedge clk) disable iff (!checking)
      clear && 32'(mem) < NUM_MEMS |=>
        active[$past(
        mem
    )*MEM_BITS+:MEM_BITS] == '0 && staging[$past(
        mem
    )*MEM_BITS+:MEM_BITS] == '0);
  end else begin : g_no_chain
    so_low :
    assert property (@(posedge clk) disable iff (!checking) !repair_so);

    logic unused_chain;
    assign unused_chain = ^{repair_si, bist_active, write, mem};
  end

endmodule

bind mlb_mbist_repair mlb_mbist_repair_chk #(
  .NUM_MEMS   (NUM_MEMS),
  .MEM_BITS   (MEM_BITS),
  .CHAIN_BITS (CHAIN_BITS),
  .CHAIN_SLOTS(CHAIN_SLOTS)
) u_mlb_mbist_repair_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .staging      (staging),
  .active       (active),
  .repair_shift (repair_shift),
  .repair_si    (repair_si),
  .repair_so    (repair_so),
  .shifting     (regs.shifting),
  .bist_active  (regs.bist_active),
  .write        (regs.write),
  .cols_selected(regs.index[0]),
  .wdata_valid  (regs.wdata_valid),
  .apply        (regs.apply),
  .load         (ra.load),
  .clear        (ra.clear),
  .mem          (ra.mem)
);
