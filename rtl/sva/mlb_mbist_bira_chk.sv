// ============================================================================
// mlb_mbist_bira_chk.sv : redundancy analysis assertions
// ============================================================================

module mlb_mbist_bira_chk #(
  parameter int unsigned ADDR_WIDTH  = 10,
  parameter int unsigned INDEX_WIDTH = 5,
  parameter int unsigned SPARE_ROWS  = 2,
  parameter int unsigned SPARE_COLS  = 2,
  parameter int unsigned ROW_SLOTS   = 2,
  parameter int unsigned COL_SLOTS   = 2,
  parameter int unsigned LIST_SLOTS  = 8,
  parameter int unsigned ENTRY_WIDTH = 4,
  parameter int unsigned ORDERS      = 6,
  parameter int unsigned STEPS       = 4
) (
  input logic clk,
  input logic rst_n,

  // pass protocol and state
  input logic pass_start,
  input logic pass_end,
  input logic fail_valid,
  input logic collecting,
  input logic draining,
  input logic searching,
  input logic done,
  input logic no_repair,
  input logic record_valid,

  // fail list
  input logic [ LIST_SLOTS-1:0] list_valid,
  input logic [ ADDR_WIDTH-1:0] list_addr [LIST_SLOTS],
  input logic [INDEX_WIDTH-1:0] list_col  [LIST_SLOTS],
  input logic [ENTRY_WIDTH-1:0] entry,

  // allocation in progress
  input logic [  ROW_SLOTS-1:0] row_enable,
  input logic [ ADDR_WIDTH-1:0] row_addr  [ROW_SLOTS],
  input logic [  COL_SLOTS-1:0] col_enable,
  input logic [INDEX_WIDTH-1:0] col_index [COL_SLOTS],

  // result
  input logic                   repairable,
  input logic [  ROW_SLOTS-1:0] best_row_enable,
  input logic [ ADDR_WIDTH-1:0] best_row_addr  [ROW_SLOTS],
  input logic [  COL_SLOTS-1:0] best_col_enable,
  input logic [INDEX_WIDTH-1:0] best_col_index [COL_SLOTS]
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

  // pass_end to done: one drain cycle, then one walk of the list per order.
  // A passing order takes a cycle per entry, at most STEPS - 1 skipped steps
  // and one to close. A failing one stops at an entry with every step used.
  // done is sampled one edge after it rises.
  localparam int unsigned ORDER_LIMIT = LIST_SLOTS + ((STEPS > 0) ? STEPS : 1);
  localparam int unsigned DONE_LIMIT = 2 + ORDERS * ORDER_LIMIT;

  localparam logic [ROW_SLOTS-1:0] ROW_PRESENT = ROW_SLOTS'((1 << SPARE_ROWS) - 1);
  localparam logic [COL_SLOTS-1:0] COL_PRESENT = COL_SLOTS'((1 << SPARE_COLS) - 1);

  // ==========================================================================
  // Packed views for $stable
  // ==========================================================================
  logic [ ROW_SLOTS*ADDR_WIDTH-1:0] best_rows_flat;
  logic [COL_SLOTS*INDEX_WIDTH-1:0] best_cols_flat;

  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_row_flat
    assign best_rows_flat[slot*ADDR_WIDTH+:ADDR_WIDTH] = best_row_addr[slot];
  end

  for (genvar slot = 0; slot < COL_SLOTS; slot++) begin : g_col_flat
    assign best_cols_flat[slot*INDEX_WIDTH+:INDEX_WIDTH] = best_col_index[slot];
  end

  // ==========================================================================
  // Pass protocol
  // ==========================================================================
  records_inside_pass :
  assert property (@(posedge clk) disable iff (!checking) fail_valid |-> collecting && !pass_start);

  record_stage_inside_pass :
  assert property (@(posedge clk) disable iff (!checking) record_valid |-> collecting || draining);

  pass_start_clears :
  assert property (@(posedge clk) disable iff (!checking) pass_start |=> !done && !repairable
      && !no_repair && list_valid == '0 && row_enable == '0 && col_enable == '0
      && best_row_enable == '0 && best_col_enable == '0);

  done_in_time :
  assert property (@(posedge clk) disable iff (!checking)
    collecting && pass_end && !pass_start |-> ##[1:DONE_LIMIT] (done || pass_start));

  done_holds :
  assert property (@(posedge clk) disable iff (!checking) done && !pass_start |=> done);

  result_holds :
  assert property (@(posedge clk) disable iff (!checking) done && !pass_start |=> $stable(
      repairable
  ) && $stable(
      best_row_enable
  ) && $stable(
      best_col_enable
  ) && $stable(
      best_rows_flat
  ) && $stable(
      best_cols_flat
  ));

  no_repair_sticky :
  assert property (@(posedge clk) disable iff (!checking) no_repair && !pass_start |=> no_repair);

  unrepairable_is_empty :
  assert property (@(posedge clk) disable iff (!checking)
    done && !repairable |-> best_row_enable == '0 && best_col_enable == '0);

  // ==========================================================================
  // Spare slots
  // ==========================================================================
  slots_present_only :
  assert property (@(posedge clk) disable iff (!checking)
    (row_enable & ~ROW_PRESENT) == '0 && (col_enable & ~COL_PRESENT) == '0
      && (best_row_enable & ~ROW_PRESENT) == '0 && (best_col_enable & ~COL_PRESENT) == '0);

  if (ROW_SLOTS > 1) begin : g_row_order
    row_slots_in_order :
    assert property (@(posedge clk) disable iff (!checking) row_enable[1] |-> row_enable[0]);

    result_rows_ascending :
    assert property (@(posedge clk) disable iff (!checking)
      best_row_enable[1] |-> best_row_enable[0] && best_row_addr[0] < best_row_addr[1]);
  end

  if (COL_SLOTS > 1) begin : g_col_order
    col_slots_in_order :
    assert property (@(posedge clk) disable iff (!checking) col_enable[1] |-> col_enable[0]);

    result_cols_ascending :
    assert property (@(posedge clk) disable iff (!checking)
      best_col_enable[1] |-> best_col_enable[0] && best_col_index[0] < best_col_index[1]);
  end

  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_row_zero
    result_unused_row_zero :
    assert property (@(posedge clk) disable iff (!checking)
      !best_row_enable[slot] |-> best_row_addr[slot] == '0);
  end

  for (genvar slot = 0; slot < COL_SLOTS; slot++) begin : g_col_zero
    result_unused_col_zero :
    assert property (@(posedge clk) disable iff (!checking)
      !best_col_enable[slot] |-> best_col_index[slot] == '0);
  end

  // ==========================================================================
  // Fail list
  // ==========================================================================
  // the search walks the list once per order and stops one past its end
  if (LIST_SLOTS + 1 < (1 << ENTRY_WIDTH)) begin : g_entry_range
    search_entry_in_range :
    assert property (@(posedge clk) disable iff (!checking)
      searching |-> entry <= ENTRY_WIDTH'(LIST_SLOTS));
  end else begin : g_entry_full
    logic unused_entry;
    assign unused_entry = ^{entry, searching};
  end

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_list
    logic [LIST_SLOTS-1:0] same_addr;
    logic [LIST_SLOTS-1:0] same_col;
    logic                  spare_covers;
    logic                  result_covers;

    for (genvar other = 0; other < LIST_SLOTS; other++) begin : g_other
      assign same_addr[other] = list_valid[other] && list_addr[other] == list_addr[slot];
      assign same_col[other]  = list_valid[other] && list_col[other] == list_col[slot];

      if (other > slot) begin : g_pair
        list_cells_distinct :
        assert property (@(posedge clk) disable iff (!checking)
          list_valid[slot] && list_valid[other] |->
            list_addr[slot] != list_addr[other] || list_col[slot] != list_col[other]);
      end
    end

    always_comb begin
      spare_covers  = 1'b0;
      result_covers = 1'b0;
      for (int row = 0; row < int'(ROW_SLOTS); row++) begin
        spare_covers |= row_enable[row] && row_addr[row] == list_addr[slot];
        result_covers |= best_row_enable[row] && best_row_addr[row] == list_addr[slot];
      end
      for (int col = 0; col < int'(COL_SLOTS); col++) begin
        spare_covers |= col_enable[col] && col_index[col] == list_col[slot];
        result_covers |= best_col_enable[col] && best_col_index[col] == list_col[slot];
      end
    end

    list_address_limit :
    assert property (@(posedge clk) disable iff (!checking) list_valid[slot] |-> $countones(
        same_addr
    ) <= SPARE_COLS);

    list_column_limit :
    assert property (@(posedge clk) disable iff (!checking) list_valid[slot] |-> $countones(
        same_col
    ) <= SPARE_ROWS);

    list_uncovered :
    assert property (@(posedge clk) disable iff (!checking)
      (collecting || draining) && list_valid[slot] |-> !spare_covers);

    result_covers_list :
    assert property (@(posedge clk) disable iff (!checking)
      done && repairable && list_valid[slot] |-> result_covers);
  end

endmodule

bind mlb_mbist_bira mlb_mbist_bira_chk #(
  .ADDR_WIDTH (ADDR_WIDTH),
  .INDEX_WIDTH(INDEX_WIDTH),
  .SPARE_ROWS (SPARE_ROWS),
  .SPARE_COLS (SPARE_COLS),
  .ROW_SLOTS  (ROW_SLOTS),
  .COL_SLOTS  (COL_SLOTS),
  .LIST_SLOTS (LIST_SLOTS),
  .ENTRY_WIDTH(ENTRY_WIDTH),
  .ORDERS     (ORDERS),
  .STEPS      (STEPS)
) u_mlb_mbist_bira_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .pass_start     (ra.pass_start),
  .pass_end       (ra.pass_end),
  .fail_valid     (ra.fail_valid),
  .collecting     (state == BIRA_COLLECT),
  .draining       (state == BIRA_DRAIN),
  .searching      (searching),
  .done           (ra.done),
  .no_repair      (no_repair),
  .record_valid   (record_valid),
  .list_valid     (list_valid),
  .list_addr      (list_addr),
  .list_col       (list_col),
  .entry          (entry),
  .row_enable     (row_enable),
  .row_addr       (row_addr),
  .col_enable     (col_enable),
  .col_index      (col_index),
  .repairable     (ra.repairable),
  .best_row_enable(best_row_enable),
  .best_row_addr  (best_row_addr),
  .best_col_enable(best_col_enable),
  .best_col_index (best_col_index)
);
