// ============================================================================
// mlb_mbist_repair_chk.sv : repair register and chain assertions
// ============================================================================

module mlb_mbist_repair_chk
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS    = 2,
  parameter int unsigned MEM_BITS    = 34,
  parameter int unsigned MEM_SLOTS   = 34,
  parameter int unsigned CHAIN_BITS  = 68,
  parameter int unsigned CHAIN_SLOTS = 68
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

  // analysis and March engine
  input logic                       load,
  input logic                       clear,
  input logic                       commit,
  input logic                       restore,
  input logic [MEM_INDEX_WIDTH-1:0] mem,
  input logic [      MEM_SLOTS-1:0] alloc_image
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
  // Engine strobes
  // ==========================================================================
  engine_strobes_exclusive :
  assert property (@(posedge clk) disable iff (!checking) $onehot0({load, clear, commit, restore}));

  engine_strobes_in_bist :
  assert property (@(posedge clk) disable iff (!checking)
    load || clear || commit || restore |-> bist_active && !write);

  // ==========================================================================
  // Sources kept apart for the shared load selects
  // ==========================================================================
  write_alone :
  assert property (@(posedge clk) disable iff (!checking) write |-> !repair_shift && !bist_active);

  apply_apart_from_engine :
  assert property (@(posedge clk) disable iff (!checking)
    apply |-> !(load || clear || commit || restore));

  // ==========================================================================
  // Active stage
  // ==========================================================================
  // The repair ports change only on an update, never from a shift or a write.
  active_only_on_update :
  assert property (@(posedge clk) disable iff (!checking)
    !apply && !load && !clear && !restore |=> $stable(
      active
  ));

  apply_copies_staging :
  assert property (@(posedge clk) disable iff (!checking)
    apply && !load && !clear && !commit && !restore |=> active == $past(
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
      repair_shift && !bist_active && !write && !commit |=>
        staging == {$past(
        repair_si
    ), $past(
        staging[CHAIN_SLOTS-1:1]
    )});

    chain_holds_during_bist :
    assert property (@(posedge clk) disable iff (!checking)
      bist_active && !write && !commit |=> $stable(
        staging
    ));

    // ========================================================================
    // Engine updates, per memory
    // ========================================================================
    // Each property takes its memory's slice of the ports directly. A net
    // derived inside the checker can be sampled after the edge in Verilator.
    for (genvar m = 0; m < NUM_MEMS; m++) begin : g_memory
      localparam int unsigned LOW = m * MEM_BITS;

      active_changes_on_own_update :
      assert property (@(posedge clk) disable iff (!checking)
        !apply && !(32'(mem) == m && (load || clear || restore)) |=> $stable(
          active[LOW+:MEM_BITS]
      ));

      staging_changes_on_own_commit :
      assert property (@(posedge clk) disable iff (!checking)
        load || clear || restore || (commit && 32'(mem) != m) |=> $stable(
          staging[LOW+:MEM_BITS]
      ));

      clear_empties_active :
      assert property (@(posedge clk) disable iff (!checking)
        32'(mem) == m && clear |=> active[LOW+:MEM_BITS] == '0);

      load_takes_allocation :
      assert property (@(posedge clk) disable iff (!checking)
        32'(mem) == m && load |=> active[LOW+:MEM_BITS] == $past(
          alloc_image[MEM_BITS-1:0]
      ));

      commit_copies_active :
      assert property (@(posedge clk) disable iff (!checking)
        32'(mem) == m && commit |=> staging[LOW+:MEM_BITS] == $past(
          active[LOW+:MEM_BITS]
      ) && $stable(
          active[LOW+:MEM_BITS]
      ));

      restore_copies_staging :
      assert property (@(posedge clk) disable iff (!checking)
        32'(mem) == m && restore |=> active[LOW+:MEM_BITS] == $past(
          staging[LOW+:MEM_BITS]
      ) && $stable(
          staging[LOW+:MEM_BITS]
      ));
    end
  end else begin : g_no_chain
    so_low :
    assert property (@(posedge clk) disable iff (!checking) !repair_so);

    logic unused_chain;
    assign unused_chain = ^{repair_si, mem, alloc_image};
  end

endmodule

bind mlb_mbist_repair mlb_mbist_repair_chk #(
  .NUM_MEMS   (NUM_MEMS),
  .MEM_BITS   (MEM_BITS),
  .MEM_SLOTS  (MEM_SLOTS),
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
  .commit       (ra.commit),
  .restore      (ra.restore),
  .mem          (ra.mem),
  .alloc_image  (alloc_image)
);
