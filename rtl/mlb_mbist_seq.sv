// ============================================================================
// mlb_mbist_seq.sv : March engine, passes and memory result codes
// ============================================================================

module mlb_mbist_seq
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS     = 2,
  parameter int unsigned ADDR_WIDTH   = 10,
  parameter int unsigned DATA_WIDTH   = 32,
  parameter int unsigned READ_LATENCY = 1
) (
  input logic                clk,
  input logic                rst_n,
        mlb_mbist_if.seq     mbist,
        mlb_mbist_mem_if.seq mem,
        mlb_mbist_ra_if.seq  ra
);

  // cycles from a request to its compare and to its fail record
  localparam int unsigned COMPARE_DEPTH = READ_LATENCY + 1;
  localparam int unsigned RECORD_DEPTH = READ_LATENCY + 2;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_PASS,
    SEQ_ELEMENT,
    SEQ_RUN,
    SEQ_DRAIN,
    SEQ_ANALYSIS,
    SEQ_STOP
  } seq_state_e;

  // background bits of the even and the odd bit positions
  localparam int unsigned PATTERN_WIDTH = 2;

  // odd bit positions, for the column term of the backgrounds
  function automatic logic [PATTERN_WIDTH-1:0] odd_bits();
    for (int b = 0; b < PATTERN_WIDTH; b++) begin
      odd_bits[b] = 1'(b & 1);
    end
  endfunction

  localparam logic [PATTERN_WIDTH-1:0] ODD_BITS = odd_bits();

  // result codes stored without their constant top bit
  localparam int unsigned CODE_WIDTH = $clog2(RESULT_FAIL_AFTER_REPAIR + 1);

  seq_state_e                                            state;
  seq_state_e                                            state_next;

  logic       [            NUM_MEMS-1:0]                 selected;
  logic       [            NUM_MEMS-1:0]                 remaining;
  logic       [            NUM_MEMS-1:0]                 remaining_after;
  logic       [            NUM_MEMS-1:0]                 current_hot;
  logic       [     MEM_INDEX_WIDTH-1:0]                 current;
  logic                                                  verify;
  logic                                                  pass_failed;

  logic       [          ADDR_WIDTH-1:0]                 index;
  logic       [          ADDR_WIDTH-1:0]                 index_next;
  logic       [        NUM_ELEMENTS-1:0]                 element_hot;
  logic       [             MAX_OPS-1:0]                 op_hot;
  logic       [       ELEMENT_WIDTH-1:0]                 element_word;
  logic       [      OP_COUNT_WIDTH-1:0]                 element_count;
  logic                                                  element_down;
  logic       [            OP_WIDTH-1:0]                 element_op;

  logic                                                  running;
  logic                                                  restart;
  logic                                                  element_clk;
  logic                                                  op_clk;
  logic                                                  index_step;
  logic                                                  index_clk;
  logic                                                  op_last;
  logic                                                  element_end;
  logic                                                  in_flight;
  logic                                                  repair_found;
  logic                                                  finish;
  logic       [          CODE_WIDTH-1:0]                 finish_code;
  logic                                                  start_run;
  logic                                                  stop_last;
  logic                                                  row_term;
  logic                                                  col_term;
  logic                                                  flip;
  logic       [       PATTERN_WIDTH-1:0]                 column_bits;

  logic       [       COMPARE_DEPTH-1:0]                 read_pipe;
  logic       [        RECORD_DEPTH-1:0]                 flight_pipe;
  logic       [       COMPARE_DEPTH-1:0]                 flip_pipe;
  logic       [          ADDR_WIDTH-1:0]                 request_addr;
  logic       [       COMPARE_DEPTH-1:0][ADDR_WIDTH-1:0] addr_pipe;
  logic       [          ADDR_WIDTH-1:0]                 compare_addr;
  logic                                                  compare_valid;
  logic       [            NUM_MEMS-1:0]                 compare_hot;
  logic       [            NUM_MEMS-1:0]                 compare_select;
  logic                                                  compare_flip;
  logic       [          DATA_WIDTH-1:0]                 compare_data;
  logic       [       PATTERN_WIDTH-1:0]                 expected_pattern;
  logic       [       PATTERN_WIDTH-1:0]                 compare_pattern;
  logic       [          DATA_WIDTH-1:0]                 compare_bits;
  logic                                                  compare_fail;
  logic       [          ADDR_WIDTH-1:0]                 record_addr;
  logic       [          DATA_WIDTH-1:0]                 record_bits;
  logic                                                  record_valid;
  logic                                                  record_counted;

  logic                                                  run_clear;
  logic                                                  count_clear;
  logic                                                  working_clk;
  logic       [MEM_FAIL_COUNT_WIDTH-1:0]                 working;
  logic       [MEM_FAIL_COUNT_WIDTH-1:0]                 count_next;
  logic                                                  count_full;
  logic                                                  count_step;
  logic       [          CODE_WIDTH-1:0]                 result_next;
  logic       [          CODE_WIDTH-1:0]                 results          [NUM_MEMS];
  logic       [MEM_FAIL_COUNT_WIDTH-1:0]                 fail_counts      [NUM_MEMS];

  logic                                                  first_clk;
  logic                                                  first_take;
  logic                                                  first_valid;
  logic       [     MEM_INDEX_WIDTH-1:0]                 first_mem;
  logic       [          ADDR_WIDTH-1:0]                 first_addr;
  logic       [          DATA_WIDTH-1:0]                 first_bits;
  logic                                                  done;

  // ==========================================================================
  // Memory under test
  // ==========================================================================
  assign selected        = mbist.select;

  // The lowest remaining memory is under test. Finishing it clears its bit.
  assign remaining_after = remaining & (remaining - 1'b1);
  assign current_hot     = remaining ^ remaining_after;

  always_comb begin
    current = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (current_hot[m]) begin
        current = MEM_INDEX_WIDTH'(m);
      end
    end
  end

  // ==========================================================================
  // Program decode
  // ==========================================================================
  // The element and the operation in it are one-hot, so each field is an
  // AND-OR of the program bits.
  always_comb begin
    element_word = '0;
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      element_word = element_word | (mbist.march[e*ELEMENT_WIDTH+:ELEMENT_WIDTH] & {ELEMENT_WIDTH{element_hot[e]}});
    end
  end

  assign element_count = element_word[ELEMENT_COUNT_LSB+:OP_COUNT_WIDTH];
  assign element_down  = element_word[ELEMENT_DOWN];

  always_comb begin
    element_op = '0;
    op_last    = 1'b0;
    for (int k = 0; k < MAX_OPS; k++) begin
      element_op = element_op | (element_word[k*OP_WIDTH+:OP_WIDTH] & {OP_WIDTH{op_hot[k]}});
      op_last    = op_last || (op_hot[k] && element_count == OP_COUNT_WIDTH'(k + 1));
    end
  end

  assign running = (state == SEQ_RUN);

  // ==========================================================================
  // Background
  // ==========================================================================
  // Every bit of a word is flip, and the odd bits also invert with the column
  // term, so the word needs no per-bit arithmetic.
  assign row_term = (mbist.background == BG_CHECKERBOARD) || (mbist.background == BG_ROW_STRIPE);
  assign col_term = (mbist.background == BG_CHECKERBOARD) || (mbist.background == BG_COL_STRIPE);
  assign flip = element_op[OP_INVERSE] ^ (row_term && (index[0] ^ element_down));
  assign column_bits = ODD_BITS & {PATTERN_WIDTH{col_term}};

  // ==========================================================================
  // Pass decisions
  // ==========================================================================
  assign in_flight = |flight_pipe;
  assign repair_found = pass_failed && mbist.repair_en && ra.repairable;
  assign start_run = (state == SEQ_IDLE) && mbist.start;
  assign run_clear = !rst_n || start_run;

  // a memory is finished unless a verify pass follows
  assign finish = (state == SEQ_DRAIN && !in_flight && verify)
                  || (state == SEQ_ANALYSIS && ra.done && !repair_found);

  always_comb begin
    if (verify) begin
      finish_code = CODE_WIDTH'(pass_failed ? RESULT_FAIL_AFTER_REPAIR : RESULT_REPAIRED);
    end else if (!pass_failed) begin
      finish_code = CODE_WIDTH'(RESULT_GOOD);
    end else if (!mbist.repair_en) begin
      finish_code = CODE_WIDTH'(RESULT_FAIL);
    end else begin
      finish_code = CODE_WIDTH'(RESULT_UNREPAIRABLE);
    end
  end

  // ==========================================================================
  // Run state machine
  // ==========================================================================
  always_comb begin
    state_next = state;

    unique case (state)
      SEQ_IDLE: begin
        if (mbist.start) begin
          if (mbist.abort || selected == '0) begin
            state_next = SEQ_STOP;
          end else begin
            state_next = SEQ_PASS;
          end
        end
      end

      SEQ_PASS: begin
        state_next = mbist.abort ? SEQ_STOP : SEQ_ELEMENT;
      end

      // one idle cycle between elements, where the next count is checked
      SEQ_ELEMENT: begin
        if (mbist.abort) begin
          state_next = SEQ_STOP;
        end else if (element_count == '0) begin
          state_next = SEQ_DRAIN;
        end else begin
          state_next = SEQ_RUN;
        end
      end

      SEQ_RUN: begin
        if (mbist.abort) begin
          state_next = SEQ_STOP;
        end else if (element_end) begin
          state_next = element_hot[NUM_ELEMENTS-1] ? SEQ_DRAIN : SEQ_ELEMENT;
        end
      end

      SEQ_DRAIN: begin
        if (finish) begin
          state_next = (mbist.abort || remaining_after == '0) ? SEQ_IDLE : SEQ_PASS;
        end else if (mbist.abort) begin
          state_next = SEQ_STOP;
        end else if (!in_flight) begin
          state_next = SEQ_ANALYSIS;
        end
      end

      SEQ_ANALYSIS: begin
        if (finish) begin
          state_next = (mbist.abort || remaining_after == '0) ? SEQ_IDLE : SEQ_PASS;
        end else if (mbist.abort) begin
          state_next = SEQ_STOP;
        end else if (ra.done) begin
          state_next = SEQ_PASS;
        end
      end

      SEQ_STOP: begin
        if (!in_flight) begin
          state_next = SEQ_IDLE;
        end
      end

      default: begin
        state_next = SEQ_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      done  <= 1'b0;
    end else begin
      state <= state_next;
      done  <= (state != SEQ_IDLE) && (state_next == SEQ_IDLE);
    end
  end

  // ==========================================================================
  // Pass control
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining   <= '0;
      verify      <= 1'b0;
      pass_failed <= 1'b0;
    end else begin
      // An abort with the start leaves nothing remaining, so no stage is restored.
      if (start_run) begin
        remaining <= mbist.abort ? '0 : selected;
      end else if (finish) begin
        remaining <= remaining_after;
      end

      if (state == SEQ_IDLE || finish) begin
        verify <= 1'b0;
      end else if (ra.load) begin
        verify <= 1'b1;
      end

      if (state == SEQ_PASS) begin
        pass_failed <= 1'b0;
      end else if (record_valid) begin
        pass_failed <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Element, operation and address counters
  // ==========================================================================
  // The address counter always counts up. A down element reads it inverted,
  // so the last address of every element wraps it back to zero, and its
  // carry out is the end of the element. The counters load through clock
  // gates, so a hold costs no multiplexer per bit.
  assign restart     = !rst_n || state == SEQ_PASS;
  assign index_step  = running && op_last;
  assign index_next  = index + 1'b1;
  assign element_end = index_step && &index;

  mlb_clock_gate u_element_gate (
    .clk_i   (clk),
    .enable_i(restart || element_end),
    .clk_o   (element_clk)
  );

  mlb_clock_gate u_op_gate (
    .clk_i   (clk),
    .enable_i(restart || running),
    .clk_o   (op_clk)
  );

  always_ff @(posedge element_clk) begin
    element_hot <= restart ? NUM_ELEMENTS'(1) : element_hot << 1;
  end

  always_ff @(posedge op_clk) begin
    op_hot <= (restart || op_last) ? MAX_OPS'(1) : op_hot << 1;
  end

  mlb_clock_gate u_index_gate (
    .clk_i   (clk),
    .enable_i(restart || index_step),
    .clk_o   (index_clk)
  );

  always_ff @(posedge index_clk) begin
    index <= restart ? '0 : index_next;
  end

  // ==========================================================================
  // Compare and record pipelines
  // ==========================================================================
  // An operation is in flight from its request until its fail record while
  // it is a read or ends an address.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe   <= '0;
      flight_pipe <= '0;
    end else begin
      read_pipe   <= COMPARE_DEPTH'({read_pipe, running && !element_op[OP_WRITE]});
      flight_pipe <= RECORD_DEPTH'({flight_pipe, running && (!element_op[OP_WRITE] || op_last)});
    end
  end

  always_ff @(posedge clk) begin
    flip_pipe <= COMPARE_DEPTH'({flip_pipe, flip});
    addr_pipe <= (COMPARE_DEPTH * ADDR_WIDTH)'({addr_pipe, request_addr});
  end

  assign compare_addr         = addr_pipe[COMPARE_DEPTH-1];

  // ==========================================================================
  // Memory requests
  // ==========================================================================
  assign mem.sel              = current;
  assign mem.en               = running;
  assign mem.we               = element_op[OP_WRITE];
  assign mem.addr             = request_addr;

  assign request_addr         = index ^ {ADDR_WIDTH{element_down}};
  assign mem.write_pattern    = {PATTERN_WIDTH{flip}} ^ column_bits;
  assign mem.cmp_valid        = read_pipe[COMPARE_DEPTH-1];
  assign mem.expected_pattern = expected_pattern;

  assign expected_pattern     = {PATTERN_WIDTH{flip_pipe[COMPARE_DEPTH-1]}} ^ column_bits;

  // ==========================================================================
  // Compare and fail records
  // ==========================================================================
  // Only the collar under compare is taken, and neither it nor the expected
  // word outside a compare and in reset, so the failing bits are zero there
  // and the record bits need no reset of their own. The collar select and
  // the flip of a compare are registered a stage early, which is exact
  // because the memory under test cannot change while a read is in flight.
  always_ff @(posedge clk) begin
    compare_select <= current_hot & {NUM_MEMS{rst_n && read_pipe[COMPARE_DEPTH-2]}};
    compare_flip   <= rst_n && read_pipe[COMPARE_DEPTH-2] && flip_pipe[COMPARE_DEPTH-2];
  end

  assign compare_valid = rst_n && read_pipe[COMPARE_DEPTH-1];
  assign compare_hot   = compare_select & {NUM_MEMS{rst_n}};

  always_comb begin
    compare_data = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      compare_data = compare_data | (mem.read_data[m] & {DATA_WIDTH{compare_hot[m]}});
    end
  end

  assign compare_pattern = {PATTERN_WIDTH{compare_flip && rst_n}} ^ (column_bits & {PATTERN_WIDTH{compare_valid}});

  for (genvar b = 0; b < DATA_WIDTH; b++) begin : g_compare
    assign compare_bits[b] = compare_data[b] ^ compare_pattern[b%PATTERN_WIDTH];
  end

  assign compare_fail = |compare_bits;

  always_ff @(posedge clk) begin
    record_addr <= compare_addr;
    record_bits <= compare_bits;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= compare_fail;
    end
  end

  assign record_counted = record_valid && !verify;

  assign ra.mem         = current;
  assign ra.pass_start  = (state == SEQ_PASS) && !verify;
  assign ra.pass_end    = (state == SEQ_DRAIN) && !in_flight && !verify;
  assign ra.fail_valid  = record_counted;
  assign ra.fail_addr   = record_addr;
  assign ra.fail_bits   = record_bits;

  // ==========================================================================
  // Repair stages
  // ==========================================================================
  // The test pass runs on the bare array and the verify pass on the found
  // repair, both in the active stage. A clean finish keeps the active stage
  // in staging, and any other end takes the staging stage back. A stopped
  // run still has the memory under test in remaining, and a run that tested
  // nothing has none.
  assign stop_last      = (state == SEQ_STOP) && !in_flight;
  assign ra.clear       = (state == SEQ_PASS) && !verify && mbist.repair_en;
  assign ra.load        = (state == SEQ_ANALYSIS) && ra.done && repair_found && !mbist.abort;
  assign ra.commit      = finish && mbist.repair_en && !pass_failed;
  assign ra.restore     = mbist.repair_en && ((finish && pass_failed) || (stop_last && |remaining));

  // ==========================================================================
  // Fail counts and result codes
  // ==========================================================================
  // Only the memory under test counts or finishes, and its count is still
  // zero when its test pass begins, so one working count serves every
  // memory. It clears with the run and at each test pass. Each memory loads
  // the next count and its code together through its own clock gate. The
  // code is NOT_RUN until the memory finishes and no step comes with a
  // finish, so either load keeps the other field.
  assign count_clear    = run_clear || ra.pass_start;

  mlb_clock_gate u_working_gate (
    .clk_i   (clk),
    .enable_i(count_clear || count_step),
    .clk_o   (working_clk)
  );

  always_ff @(posedge working_clk) begin
    working <= count_next;
  end

  assign count_full = &working;
  assign count_step = record_counted && !count_full && !run_clear;

  always_comb begin
    logic carry;
    carry = count_step;
    for (int i = 0; i < MEM_FAIL_COUNT_WIDTH; i++) begin
      count_next[i] = (working[i] ^ carry) && !count_clear;
      carry         = carry && working[i];
    end
  end

  assign result_next = (finish && !run_clear) ? finish_code : CODE_WIDTH'(RESULT_NOT_RUN);

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_memory
    logic                            count_clk;
    logic [MEM_FAIL_COUNT_WIDTH-1:0] count;
    logic [          CODE_WIDTH-1:0] result;

    mlb_clock_gate u_count_gate (
      .clk_i   (clk),
      .enable_i(run_clear || (current_hot[m] && (count_step || finish))),
      .clk_o   (count_clk)
    );

    always_ff @(posedge count_clk) begin
      count  <= count_next;
      result <= result_next;
    end

    assign fail_counts[m] = count;
    assign results[m]     = result;
  end

  // ==========================================================================
  // First fail
  // ==========================================================================
  // The record is taken at the compare, a cycle before the fail record
  // leaves for the analysis. The failing bits are zero in reset and in idle,
  // so loading them also clears them.
  assign first_take = compare_fail && !verify && !first_valid;

  mlb_clock_gate u_first_gate (
    .clk_i   (clk),
    .enable_i(run_clear || first_take),
    .clk_o   (first_clk)
  );

  always_ff @(posedge first_clk) begin
    if (!rst_n || start_run) begin
      first_valid <= 1'b0;
      first_mem   <= '0;
      first_addr  <= '0;
    end else begin
      first_valid <= 1'b1;
      first_mem   <= current;
      first_addr  <= compare_addr;
    end
    first_bits <= compare_bits;
  end

  // ==========================================================================
  // Register file side
  // ==========================================================================
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_result
    assign mbist.result[m*RESULT_WIDTH+:RESULT_WIDTH] = RESULT_WIDTH'(results[m]);
    assign mbist.fail_count[m*MEM_FAIL_COUNT_WIDTH+:MEM_FAIL_COUNT_WIDTH] = fail_counts[m];
  end

  assign mbist.done        = done;
  assign mbist.first_valid = first_valid;
  assign mbist.first_mem   = first_mem;
  assign mbist.first_addr  = first_addr;
  assign mbist.first_bits  = first_bits;

endmodule
