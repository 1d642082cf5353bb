// ============================================================================
// mlb_mbist_bira.sv : redundancy analysis and spare allocation
// ============================================================================

module mlb_mbist_bira
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS   = 2,
  parameter int unsigned ADDR_WIDTH = 10,
  parameter int unsigned DATA_WIDTH = 32,
  parameter int unsigned SPARE_ROWS = 2,
  parameter int unsigned SPARE_COLS = 2
) (
  input logic                clk,
  input logic                rst_n,
        mlb_mbist_ra_if.bira ra
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned ROW_SLOTS = (SPARE_ROWS > 0) ? SPARE_ROWS : 1;
  localparam int unsigned COL_SLOTS = (SPARE_COLS > 0) ? SPARE_COLS : 1;
  localparam int unsigned INDEX_WIDTH = $clog2(DATA_WIDTH);
  localparam int unsigned TREE_LEAVES = 1 << INDEX_WIDTH;
  localparam int unsigned COUNT_WIDTH = 2;

  // A cell enters the list only while its address holds at most SPARE_COLS
  // listed cells and its bit position at most SPARE_ROWS, and no spare covers
  // it. Any repair has at most SPARE_ROWS rows and SPARE_COLS columns beyond
  // the must-repair spares, so it covers at most 2 x SPARE_ROWS x SPARE_COLS
  // listed cells. A cell that finds the list full therefore proves that no
  // repair exists.
  localparam int unsigned LIST_SIZE = 2 * SPARE_ROWS * SPARE_COLS;
  localparam int unsigned LIST_SLOTS = (LIST_SIZE > 0) ? LIST_SIZE : 1;

  localparam int unsigned STEPS = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned STEP_SLOTS = (STEPS > 0) ? STEPS : 1;
  localparam int unsigned STEP_WIDTH = $clog2(STEPS + 2);
  localparam int unsigned STEP_INDEX_WIDTH = (STEP_SLOTS > 1) ? $clog2(STEP_SLOTS) : 1;
  localparam int unsigned ENTRY_WIDTH = $clog2(LIST_SLOTS + 1);

  localparam int unsigned RANK_WIDTH = COUNT_WIDTH + 1 + COUNT_WIDTH + ROW_SLOTS * ADDR_WIDTH;

  localparam logic [ROW_SLOTS-1:0] ROW_PRESENT = ROW_SLOTS'((1 << SPARE_ROWS) - 1);
  localparam logic [COL_SLOTS-1:0] COL_PRESENT = COL_SLOTS'((1 << SPARE_COLS) - 1);
  localparam logic [LIST_SLOTS-1:0] LIST_PRESENT = LIST_SLOTS'((1 << LIST_SIZE) - 1);

  // ==========================================================================
  // Spare orders for the final allocation
  // ==========================================================================
  // Every order of SPARE_ROWS rows and SPARE_COLS columns, one bit per step
  // and one for a row. The search walks the list and covers each uncovered
  // cell with the next spare of the order. The minimal repair covers that
  // cell with a row or a column, so the order that follows its choices
  // rebuilds it, and nothing smaller covers the list.
  function automatic int unsigned ones(input int unsigned value);
    int unsigned total = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      total += (value >> bit_index) & 1;
    end
    return total;
  endfunction

  function automatic int unsigned count_orders();
    int unsigned found = 0;
    for (int unsigned pattern = 0; pattern < (1 << STEPS); pattern++) begin
      if (ones(pattern) == SPARE_ROWS) begin
        found++;
      end
    end
    return found;
  endfunction

  localparam int unsigned ORDERS = count_orders();
  localparam int unsigned ORDER_WIDTH = (ORDERS > 1) ? $clog2(ORDERS) : 1;

  function automatic logic [ORDERS-1:0][STEP_SLOTS-1:0] build_orders();
    logic        [ORDERS-1:0][STEP_SLOTS-1:0] orders = '0;
    int unsigned                              found = 0;
    for (int unsigned pattern = 0; pattern < (1 << STEPS); pattern++) begin
      if (ones(pattern) == SPARE_ROWS) begin
        orders[found] = STEP_SLOTS'(pattern);
        found++;
      end
    end
    return orders;
  endfunction

  localparam logic [ORDERS-1:0][STEP_SLOTS-1:0] SPARE_ORDERS = build_orders();
  localparam logic [ORDER_WIDTH-1:0] LAST_ORDER = ORDER_WIDTH'(ORDERS - 1);

  // ==========================================================================
  // Build checks
  // ==========================================================================
  if (NUM_MEMS > MAX_MEMS || SPARE_ROWS > MAX_SPARES || SPARE_COLS > MAX_SPARES
      || DATA_WIDTH > MAX_DATA_WIDTH || ADDR_WIDTH > MAX_ADDR_WIDTH) begin : g_range_error
    $error("mlb_mbist_bira: parameter outside the datasheet range");
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Magnitude compares are written as gates. Operator compares become
  // prefix adders in the flow, several times larger at these widths.
  function automatic logic addr_less(input logic [ADDR_WIDTH-1:0] left,
                                     input logic [ADDR_WIDTH-1:0] right);
    logic less;
    less = 1'b0;
    for (int unsigned position = 0; position < ADDR_WIDTH; position++) begin
      less = (!left[position] && right[position]) || (left[position] == right[position] && less);
    end
    return less;
  endfunction

  function automatic logic rank_less(input logic [RANK_WIDTH-1:0] left,
                                     input logic [RANK_WIDTH-1:0] right);
    logic less;
    less = 1'b0;
    for (int unsigned position = 0; position < RANK_WIDTH; position++) begin
      less = (!left[position] && right[position]) || (left[position] == right[position] && less);
    end
    return less;
  endfunction

  function automatic logic index_less(input logic [INDEX_WIDTH-1:0] left,
                                      input logic [INDEX_WIDTH-1:0] right);
    logic less;
    less = 1'b0;
    for (int unsigned position = 0; position < INDEX_WIDTH; position++) begin
      less = (!left[position] && right[position]) || (left[position] == right[position] && less);
    end
    return less;
  endfunction

  // Hits per address or bit position never exceed MAX_SPARES, so a count
  // saturated at two is exact.
  function automatic logic [COUNT_WIDTH-1:0] count_hits(input logic [LIST_SLOTS-1:0] hits);
    logic [2*LIST_SLOTS-1:0] any;
    logic [2*LIST_SLOTS-1:0] two;
    for (int unsigned slot = 0; slot < LIST_SLOTS; slot++) begin
      any[LIST_SLOTS+slot] = hits[slot];
      two[LIST_SLOTS+slot] = 1'b0;
    end
    for (int unsigned node = LIST_SLOTS - 1; node >= 1; node--) begin
      any[node] = any[2*node] || any[2*node+1];
      two[node] = two[2*node] || two[2*node+1] || (any[2*node] && any[2*node+1]);
    end
    return {two[1], any[1] && !two[1]};
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================
  typedef enum logic [2:0] {
    BIRA_IDLE,
    BIRA_COLLECT,
    BIRA_DRAIN,
    BIRA_SEARCH,
    BIRA_DONE
  } bira_state_e;

  bira_state_e                   state;
  bira_state_e                   state_next;
  logic                          no_repair;
  logic                          searching;

  // record stage
  logic                          bits_any;
  logic                          bits_two;
  logic                          bits_many;
  logic        [INDEX_WIDTH-1:0] bits_low;
  logic        [INDEX_WIDTH-1:0] bits_high;
  logic        [INDEX_WIDTH-1:0] bits_ones;
  logic        [INDEX_WIDTH-1:0] bits_zeros;
  logic                          bits_over;
  logic                          record_valid;
  logic        [ ADDR_WIDTH-1:0] record_addr;
  logic                          record_over;
  logic                          record_two;
  logic        [INDEX_WIDTH-1:0] record_low;
  logic        [INDEX_WIDTH-1:0] record_high;

  // fail list
  logic        [ LIST_SLOTS-1:0] list_valid;
  logic        [ ADDR_WIDTH-1:0] list_addr        [LIST_SLOTS];
  logic        [INDEX_WIDTH-1:0] list_col         [LIST_SLOTS];
  logic        [ LIST_SLOTS-1:0] addr_hit;
  logic        [ LIST_SLOTS-1:0] low_hit;
  logic        [ LIST_SLOTS-1:0] high_hit;
  logic        [ LIST_SLOTS-1:0] list_clear;
  logic        [ LIST_SLOTS-1:0] list_free;
  logic        [ LIST_SLOTS-1:0] insert_low;
  logic        [ LIST_SLOTS-1:0] insert_high;

  // allocation, must-repair spares first, then the picks of the search
  logic        [  ROW_SLOTS-1:0] row_enable;
  logic        [ ADDR_WIDTH-1:0] row_addr         [ ROW_SLOTS];
  logic        [  COL_SLOTS-1:0] col_enable;
  logic        [INDEX_WIDTH-1:0] col_index        [ COL_SLOTS];
  logic        [  ROW_SLOTS-1:0] forced_rows;
  logic        [  COL_SLOTS-1:0] forced_cols;
  logic        [COUNT_WIDTH-1:0] free_rows;
  logic        [COUNT_WIDTH-1:0] free_cols;
  logic        [  ROW_SLOTS-1:0] row_write;
  logic        [  COL_SLOTS-1:0] col_write_first;
  logic        [  COL_SLOTS-1:0] col_write_second;

  logic        [ ADDR_WIDTH-1:0] operand_addr;
  logic        [INDEX_WIDTH-1:0] operand_col;

  // record decisions
  logic                          row_covered;
  logic                          low_covered;
  logic                          high_covered;
  logic                          record_live;
  logic                          low_new;
  logic                          high_new;
  logic        [COUNT_WIDTH-1:0] listed_at_addr;
  logic        [COUNT_WIDTH+1:0] cells_at_addr;
  logic                          must_row;
  logic                          low_must;
  logic                          high_must;
  logic                          take_row;
  logic                          take_low_col;
  logic                          take_high_col;
  logic                          take_first_col;
  logic                          take_second_col;
  logic                          low_insert;
  logic                          high_insert;
  logic                          record_fail;

  // search
  logic        [ORDER_WIDTH-1:0] order;
  logic        [ STEP_WIDTH-1:0] step;
  logic        [ENTRY_WIDTH-1:0] entry;
  logic        [ STEP_SLOTS-1:0] order_steps;
  logic        [ LIST_SLOTS-1:0] entry_select;
  logic                          entry_valid;
  logic                          entry_end;
  logic                          need_spare;
  logic                          order_fail;
  logic                          order_pass;
  logic                          order_end;
  logic                          search_end;
  logic                          search_row;
  logic                          search_col;

  // best allocation so far, rows and columns in ascending order
  logic                          best_valid;
  logic        [  ROW_SLOTS-1:0] best_row_enable;
  logic        [ ADDR_WIDTH-1:0] best_row_addr    [ ROW_SLOTS];
  logic        [  COL_SLOTS-1:0] best_col_enable;
  logic        [INDEX_WIDTH-1:0] best_col_index   [ COL_SLOTS];
  logic                          best_clear;
  logic        [ ADDR_WIDTH-1:0] sorted_row_addr  [ ROW_SLOTS];
  logic        [INDEX_WIDTH-1:0] sorted_col_index [ COL_SLOTS];
  logic        [ RANK_WIDTH-1:0] candidate_rank;
  logic        [ RANK_WIDTH-1:0] best_rank;
  logic        [COUNT_WIDTH-1:0] candidate_rows;
  logic        [COUNT_WIDTH-1:0] candidate_cols;
  logic        [COUNT_WIDTH-1:0] best_rows;
  logic        [COUNT_WIDTH-1:0] best_cols;
  logic        [  COUNT_WIDTH:0] candidate_total;
  logic        [  COUNT_WIDTH:0] best_total;
  logic                          candidate_better;
  logic                          best_load;
  logic                          best_clk;

  // ==========================================================================
  // Record decode
  // ==========================================================================
  // A tree over the failing bits gives the lowest failing bit, and whether
  // two or more than two bits fail.
  for (genvar level = 0; level <= INDEX_WIDTH; level++) begin : g_level
    localparam int unsigned NODES = TREE_LEAVES >> level;

    logic [      NODES-1:0] any;
    logic [      NODES-1:0] two;
    logic [      NODES-1:0] many;
    logic [INDEX_WIDTH-1:0] low  [NODES];

    if (level == 0) begin : g_leaves
      assign any  = NODES'(ra.fail_bits);
      assign two  = '0;
      assign many = '0;
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign low[node] = '0;
      end
    end else begin : g_nodes
      localparam logic [INDEX_WIDTH-1:0] HALF = INDEX_WIDTH'(1) << (level - 1);

      for (genvar node = 0; node < NODES; node++) begin : g_node
        logic left_any;
        logic right_any;
        logic left_two;
        logic right_two;

        assign left_any = g_level[level-1].any[2*node];
        assign right_any = g_level[level-1].any[2*node+1];
        assign left_two = g_level[level-1].two[2*node];
        assign right_two = g_level[level-1].two[2*node+1];
        assign any[node] = left_any || right_any;
        assign two[node] = left_two || right_two || (left_any && right_any);
        assign many[node] = g_level[level-1].many[2*node] || g_level[level-1].many[2*node+1]
                            || (left_two && right_any) || (left_any && right_two);
        assign low[node] = left_any ? g_level[level-1].low[2*node]
                                    : (g_level[level-1].low[2*node+1] | HALF);
      end
    end
  end

  assign bits_any  = g_level[INDEX_WIDTH].any[0];
  assign bits_two  = g_level[INDEX_WIDTH].two[0];
  assign bits_many = g_level[INDEX_WIDTH].many[0];
  assign bits_low  = g_level[INDEX_WIDTH].low[0];

  // The highest failing bit is read only while at most two bits fail, and
  // then it differs from the lowest exactly in the index bits where one
  // failing bit has a one and another a zero. A wider record takes a row.
  always_comb begin
    bits_ones  = '0;
    bits_zeros = '0;
    for (int unsigned position = 0; position < DATA_WIDTH; position++) begin
      for (int unsigned index = 0; index < INDEX_WIDTH; index++) begin
        if (position[index]) begin
          bits_ones[index] |= ra.fail_bits[position];
        end else begin
          bits_zeros[index] |= ra.fail_bits[position];
        end
      end
    end
  end

  assign bits_high = bits_low ^ (bits_ones & bits_zeros);

  // more failing bits than spare columns
  if (SPARE_COLS == 0) begin : g_over_any
    logic unused_many;
    assign unused_many = bits_many;
    assign bits_over   = bits_any;
  end else if (SPARE_COLS == 1) begin : g_over_two
    logic unused_many;
    assign unused_many = bits_many;
    assign bits_over   = bits_two;
  end else begin : g_over_many
    assign bits_over = bits_many;
  end

  // Records are taken only inside a pass. The data flops load every cycle
  // and are read only behind record_valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= (state == BIRA_COLLECT) && !ra.pass_start && ra.fail_valid && bits_any;
    end
  end

  always_ff @(posedge clk) begin
    record_addr <= ra.fail_addr;
    record_two  <= bits_two;
    record_low  <= bits_low;
    record_high <= bits_high;
    record_over <= bits_over;
  end

  // ==========================================================================
  // Compare against spares and list
  // ==========================================================================
  // The cover checks compare the record while collecting and the list entry
  // while searching. The operand is one AND-OR over the record and the
  // decoded entries, which maps to fewer cells than an indexed multiplexer
  // behind a select. The valid bit is part of each entry's select, so that an
  // empty slot, whose fields have no reset, reads as zero and no unknown value
  // reaches the search in a four-state simulation of the netlist.
  assign searching = (state == BIRA_SEARCH);

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_select
    assign entry_select[slot] = searching && list_valid[slot] && (entry == ENTRY_WIDTH'(slot));
  end

  always_comb begin
    operand_addr = searching ? '0 : record_addr;
    operand_col  = searching ? '0 : record_low;
    for (int unsigned slot = 0; slot < LIST_SLOTS; slot++) begin
      operand_addr |= entry_select[slot] ? list_addr[slot] : '0;
      operand_col |= entry_select[slot] ? list_col[slot] : '0;
    end
  end

  assign entry_valid = |entry_select;

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_hit
    assign addr_hit[slot] = list_valid[slot] && (list_addr[slot] == record_addr);
    assign low_hit[slot]  = list_valid[slot] && (list_col[slot] == record_low);
    assign high_hit[slot] = list_valid[slot] && (list_col[slot] == record_high);
  end

  always_comb begin
    row_covered  = 1'b0;
    low_covered  = 1'b0;
    high_covered = 1'b0;
    for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
      row_covered |= row_enable[slot] && (row_addr[slot] == operand_addr);
    end
    for (int unsigned slot = 0; slot < COL_SLOTS; slot++) begin
      low_covered |= col_enable[slot] && (col_index[slot] == operand_col);
      high_covered |= col_enable[slot] && (col_index[slot] == record_high);
    end
  end

  assign free_rows = COUNT_WIDTH'(SPARE_ROWS) - COUNT_WIDTH'($countones(row_enable));
  assign free_cols = COUNT_WIDTH'(SPARE_COLS) - COUNT_WIDTH'($countones(col_enable));

  // ==========================================================================
  // Must-repair rules
  // ==========================================================================
  // record_over is exact whatever columns are taken: with more failing bits
  // than SPARE_COLS, the bits left after any taken column still outnumber the
  // free columns.
  assign record_live = (state == BIRA_COLLECT || state == BIRA_DRAIN) && record_valid
                       && !no_repair && !row_covered;
  assign low_new = !low_covered && !(|(addr_hit & low_hit));
  assign high_new = (SPARE_COLS > 1) && record_two && !high_covered && !(|(addr_hit & high_hit));

  assign listed_at_addr = count_hits(addr_hit);
  assign cells_at_addr = (COUNT_WIDTH + 2)'(listed_at_addr) + (COUNT_WIDTH + 2)'(low_new)
                         + (COUNT_WIDTH + 2)'(high_new);
  assign must_row = record_over || (cells_at_addr > (COUNT_WIDTH + 2)'(free_cols));
  assign low_must = low_new && (count_hits(low_hit) >= free_rows);
  assign high_must = high_new && (count_hits(high_hit) >= free_rows);

  assign take_row = record_live && must_row;
  assign take_low_col = record_live && !must_row && low_must;
  assign take_high_col = record_live && !must_row && high_must;
  assign low_insert = record_live && !must_row && low_new && !low_must;
  assign high_insert = record_live && !must_row && high_new && !high_must;

  // ==========================================================================
  // Search step
  // ==========================================================================
  // One list entry per cycle. A covered entry is passed, an uncovered one
  // takes the next spare of the order, and a step whose kind of spare has
  // run out is skipped without moving on. entry == LIST_SLOTS closes a
  // covering order.
  assign entry_end = (entry == ENTRY_WIDTH'(LIST_SLOTS));

  assign need_spare = !entry_end && entry_valid && !row_covered && !low_covered;
  assign order_fail = need_spare && (step == STEP_WIDTH'(STEPS));
  assign order_pass = entry_end;
  assign order_end = order_pass || order_fail;
  assign search_end = no_repair || (order_end && order == LAST_ORDER);
  assign order_steps = SPARE_ORDERS[order];
  assign search_row  = searching && need_spare && !order_fail
                       && order_steps[step[STEP_INDEX_WIDTH-1:0]];
  assign search_col  = searching && need_spare && !order_fail
                       && !order_steps[step[STEP_INDEX_WIDTH-1:0]];

  // ==========================================================================
  // Slot assignment
  // ==========================================================================
  // The first free spare row takes operand_addr. The first free column takes
  // operand_col and the next one record_high, or record_high alone takes the
  // first.
  assign take_first_col = take_low_col || search_col;
  assign take_second_col = take_high_col;

  always_comb begin
    logic row_pending;
    logic first_pending;
    logic second_pending;
    row_pending      = take_row || search_row;
    first_pending    = take_first_col;
    second_pending   = take_second_col;
    row_write        = '0;
    col_write_first  = '0;
    col_write_second = '0;
    for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
      if (ROW_PRESENT[slot] && !row_enable[slot] && row_pending) begin
        row_write[slot] = 1'b1;
        row_pending     = 1'b0;
      end
    end
    for (int unsigned slot = 0; slot < COL_SLOTS; slot++) begin
      if (COL_PRESENT[slot] && !col_enable[slot]) begin
        if (first_pending) begin
          col_write_first[slot] = 1'b1;
          first_pending         = 1'b0;
        end else if (second_pending) begin
          col_write_second[slot] = 1'b1;
          second_pending         = 1'b0;
        end
      end
    end
  end

  // cells that a new must-repair spare covers leave the list
  assign list_clear = (take_row ? addr_hit : '0) | (take_low_col ? low_hit : '0)
                      | (take_high_col ? high_hit : '0);
  assign list_free = LIST_PRESENT & ~(list_valid & ~list_clear);

  always_comb begin
    logic low_pending;
    logic high_pending;
    low_pending  = low_insert;
    high_pending = high_insert;
    insert_low   = '0;
    insert_high  = '0;
    for (int unsigned slot = 0; slot < LIST_SLOTS; slot++) begin
      if (list_free[slot]) begin
        if (low_pending) begin
          insert_low[slot] = 1'b1;
          low_pending      = 1'b0;
        end else if (high_pending) begin
          insert_high[slot] = 1'b1;
          high_pending      = 1'b0;
        end
      end
    end
  end

  // a must-repair spare with none free, or a sparse cell with no list room
  assign record_fail = (take_row && !(|row_write)) || (take_low_col && !(|col_write_first))
                       || (take_high_col && !(|col_write_second))
                       || (low_insert && !(|insert_low)) || (high_insert && !(|insert_high));

  // ==========================================================================
  // Candidate order
  // ==========================================================================
  // Rows and columns of the candidate sorted ascending, then compared with the
  // best: fewer spares, then more rows, then lower row addresses. Equal rows
  // with equal totals imply equal columns, so columns need no compare. The
  // rank puts the total above the missing rows above the sorted addresses,
  // so that one magnitude compare orders the whole preference.
  if (ROW_SLOTS > 1) begin : g_row_sort
    logic swap;
    assign swap = row_enable[1] && addr_less(row_addr[1], row_addr[0]);
    assign sorted_row_addr[0] = swap ? row_addr[1] : row_addr[0];
    assign sorted_row_addr[1] = swap ? row_addr[0] : row_addr[1];
    assign candidate_rank = {
      candidate_total, ~candidate_rows, sorted_row_addr[0], sorted_row_addr[1]
    };
    assign best_rank = {best_total, ~best_rows, best_row_addr[0], best_row_addr[1]};
  end else begin : g_row_single
    assign sorted_row_addr[0] = row_addr[0];
    assign candidate_rank     = {candidate_total, ~candidate_rows, sorted_row_addr[0]};
    assign best_rank          = {best_total, ~best_rows, best_row_addr[0]};
  end

  if (COL_SLOTS > 1) begin : g_col_sort
    logic swap;
    assign swap                = col_enable[1] && index_less(col_index[1], col_index[0]);
    assign sorted_col_index[0] = swap ? col_index[1] : col_index[0];
    assign sorted_col_index[1] = swap ? col_index[0] : col_index[1];
  end else begin : g_col_single
    assign sorted_col_index[0] = col_index[0];
  end

  assign candidate_rows   = COUNT_WIDTH'($countones(row_enable));
  assign candidate_cols   = COUNT_WIDTH'($countones(col_enable));
  assign best_rows        = COUNT_WIDTH'($countones(best_row_enable));
  assign best_cols        = COUNT_WIDTH'($countones(best_col_enable));
  assign candidate_total  = {1'b0, candidate_rows} + {1'b0, candidate_cols};
  assign best_total       = {1'b0, best_rows} + {1'b0, best_cols};

  assign candidate_better = !best_valid || rank_less(candidate_rank, best_rank);

  // ==========================================================================
  // Control
  // ==========================================================================
  always_comb begin
    state_next = state;
    unique case (state)
      BIRA_IDLE: begin
      end
      BIRA_COLLECT: begin
        if (ra.pass_end) begin
          state_next = BIRA_DRAIN;
        end
      end
      BIRA_DRAIN: begin
        state_next = BIRA_SEARCH;
      end
      BIRA_SEARCH: begin
        if (search_end) begin
          state_next = BIRA_DONE;
        end
      end
      BIRA_DONE: begin
      end
      default: begin
        state_next = BIRA_IDLE;
      end
    endcase
    if (ra.pass_start) begin
      state_next = BIRA_COLLECT;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= BIRA_IDLE;
      no_repair <= 1'b0;
    end else begin
      state <= state_next;
      if (ra.pass_start) begin
        no_repair <= 1'b0;
      end else if (record_fail) begin
        no_repair <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fail list
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_valid <= '0;
    end else if (ra.pass_start) begin
      list_valid <= '0;
    end else begin
      list_valid <= (list_valid & ~list_clear) | insert_low | insert_high;
    end
  end

  // Each entry loads only when a cell is inserted, through its own clock
  // gate in place of a hold multiplexer on every bit.
  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_list
    logic                   entry_clk;
    logic [ ADDR_WIDTH-1:0] addr_q;
    logic [INDEX_WIDTH-1:0] col_q;

    mlb_clock_gate u_gate (
      .clk_i   (clk),
      .enable_i(insert_low[slot] || insert_high[slot]),
      .clk_o   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      addr_q <= record_addr;
      col_q  <= insert_low[slot] ? record_low : record_high;
    end

    assign list_addr[slot] = addr_q;
    assign list_col[slot]  = col_q;
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // Each order of the search starts again from the must-repair spares. A
  // slot loads through its own clock gate, so emptying it and writing it
  // are the only cases.
  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_row_slot
    logic                  slot_clk;
    logic                  empty;
    logic                  enable_q;
    logic [ADDR_WIDTH-1:0] addr_q;

    assign empty = ra.pass_start || (searching && order_end && !forced_rows[slot]);

    mlb_clock_gate u_gate (
      .clk_i   (clk),
      .enable_i(!rst_n || empty || row_write[slot]),
      .clk_o   (slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      if (!rst_n) begin
        enable_q <= 1'b0;
        addr_q   <= '0;
      end else if (empty) begin
        enable_q <= 1'b0;
        addr_q   <= '0;
      end else begin
        enable_q <= 1'b1;
        addr_q   <= operand_addr;
      end
    end

    assign row_enable[slot] = enable_q;
    assign row_addr[slot]   = addr_q;
  end

  for (genvar slot = 0; slot < COL_SLOTS; slot++) begin : g_col_slot
    logic                   slot_clk;
    logic                   empty;
    logic                   enable_q;
    logic [INDEX_WIDTH-1:0] index_q;

    assign empty = ra.pass_start || (searching && order_end && !forced_cols[slot]);

    mlb_clock_gate u_gate (
      .clk_i   (clk),
      .enable_i(!rst_n || empty || col_write_first[slot] || col_write_second[slot]),
      .clk_o   (slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      if (!rst_n) begin
        enable_q <= 1'b0;
        index_q  <= '0;
      end else if (empty) begin
        enable_q <= 1'b0;
        index_q  <= '0;
      end else begin
        enable_q <= 1'b1;
        index_q  <= col_write_first[slot] ? operand_col : record_high;
      end
    end

    assign col_enable[slot] = enable_q;
    assign col_index[slot]  = index_q;
  end

  // ==========================================================================
  // Search
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forced_rows <= '0;
      forced_cols <= '0;
      order       <= '0;
      step        <= '0;
      entry       <= '0;
    end else if (state == BIRA_DRAIN) begin
      forced_rows <= row_enable | row_write;
      forced_cols <= col_enable | col_write_first | col_write_second;
      order       <= '0;
      step        <= '0;
      entry       <= '0;
    end else if (searching) begin
      if (order_end) begin
        order <= order + 1'b1;
        step  <= '0;
        entry <= '0;
      end else if (need_spare) begin
        step <= step + 1'b1;
        if ((|row_write) || (|col_write_first)) begin
          entry <= entry + 1'b1;
        end
      end else begin
        entry <= entry + 1'b1;
      end
    end
  end

  // best allocation, emptied by reset and pass_start
  assign best_load  = searching && !no_repair && order_pass && candidate_better;
  assign best_clear = !rst_n || ra.pass_start;

  mlb_clock_gate u_best_gate (
    .clk_i   (clk),
    .enable_i(best_clear || best_load),
    .clk_o   (best_clk)
  );

  always_ff @(posedge best_clk) begin
    if (best_clear) begin
      best_valid      <= 1'b0;
      best_row_enable <= '0;
      best_col_enable <= '0;
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        best_row_addr[slot] <= '0;
      end
      for (int unsigned slot = 0; slot < COL_SLOTS; slot++) begin
        best_col_index[slot] <= '0;
      end
    end else begin
      best_valid      <= 1'b1;
      best_row_enable <= row_enable;
      best_col_enable <= col_enable;
      best_row_addr   <= sorted_row_addr;
      best_col_index  <= sorted_col_index;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign ra.done       = (state == BIRA_DONE);
  assign ra.repairable = best_valid;
  assign ra.row_enable = best_row_enable;
  assign ra.col_enable = best_col_enable;

  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_row_out
    assign ra.row_addr[slot] = best_row_addr[slot];
  end

  for (genvar slot = 0; slot < COL_SLOTS; slot++) begin : g_col_out
    assign ra.col_index[slot] = BIT_INDEX_WIDTH'(best_col_index[slot]);
  end

endmodule
