// ============================================================================
// mlb_mbist_seq_chk.sv : March engine request, record and result assertions
// ============================================================================

module mlb_mbist_seq_chk
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS     = 2,
  parameter int unsigned ADDR_WIDTH   = 10,
  parameter int unsigned DATA_WIDTH   = 32,
  parameter int unsigned READ_LATENCY = 1
) (
  input logic clk,
  input logic rst_n,

  // register file
  input logic                                     start,
  input logic                                     abort,
  input logic [                     NUM_MEMS-1:0] select,
  input logic                                     repair_en,
  input logic                                     done,
  input logic [        NUM_MEMS*RESULT_WIDTH-1:0] result,
  input logic                                     first_valid,
  input logic [              MEM_INDEX_WIDTH-1:0] first_mem,
  input logic [                   ADDR_WIDTH-1:0] first_addr,
  input logic [                   DATA_WIDTH-1:0] first_bits,
  input logic [NUM_MEMS*MEM_FAIL_COUNT_WIDTH-1:0] fail_count,

  // memory requests and compares
  input logic [MEM_INDEX_WIDTH-1:0] mem_sel,
  input logic                       mem_en,
  input logic                       mem_we,
  input logic [     ADDR_WIDTH-1:0] mem_addr,
  input logic [MEM_INDEX_WIDTH-1:0] cmp_sel,
  input logic                       cmp_valid,
  input logic [                1:0] expected_pattern,
  input logic [     DATA_WIDTH-1:0] read_data       [NUM_MEMS],
  input logic [     DATA_WIDTH-1:0] compare_bits,

  // analysis
  input logic                       ra_pass_start,
  input logic                       ra_pass_end,
  input logic [MEM_INDEX_WIDTH-1:0] ra_mem,
  input logic                       ra_fail_valid,
  input logic [     ADDR_WIDTH-1:0] ra_fail_addr,
  input logic [     DATA_WIDTH-1:0] ra_fail_bits,
  input logic                       ra_done,
  input logic                       ra_repairable,
  input logic                       ra_clear,
  input logic                       ra_load,
  input logic                       ra_commit,
  input logic                       ra_restore,

  // engine state
  input logic                      idle,
  input logic                      pass_begin,
  input logic                      in_flight,
  input logic                      verify,
  input logic                      compare_fail,
  input logic                      record_valid,
  input logic [OP_COUNT_WIDTH-1:0] element_count,
  input logic                      finish,
  input logic                      pass_failed,
  input logic                      stop_last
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

  localparam int unsigned COMPARE_DEPTH = READ_LATENCY + 1;
  localparam int unsigned RECORD_DEPTH = READ_LATENCY + 2;
  localparam int unsigned GAP_WIDTH = 2;

  // ==========================================================================
  // Helper state
  // ==========================================================================
  logic                 aborting;
  logic                 aborting_q;
  logic [GAP_WIDTH-1:0] gap;
  logic                 stage_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborting   <= 1'b0;
      aborting_q <= 1'b0;
      gap        <= '0;
      stage_open <= 1'b0;
    end else begin
      // from a clear until the commit or restore of that memory
      if (ra_clear) begin
        stage_open <= 1'b1;
      end else if (ra_commit || ra_restore) begin
        stage_open <= 1'b0;
      end

      if (idle) begin
        aborting <= 1'b0;
      end else if (abort) begin
        aborting <= 1'b1;
      end
      aborting_q <= aborting;

      if (pass_begin || mem_en) begin
        gap <= '0;
      end else if (gap != '1) begin
        gap <= gap + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  logic [MAX_MEMS-1:0] select_slots;

  assign select_slots = MAX_MEMS'(select);

  request_to_selected_memory :
  assert property (@(posedge clk) disable iff (!checking)
    mem_en |-> 32'(mem_sel) < NUM_MEMS && select_slots[mem_sel]);

  request_only_in_run :
  assert property (@(posedge clk) disable iff (!checking) mem_en |-> !idle);

  one_memory_per_pass :
  assert property (@(posedge clk) disable iff (!checking) mem_en && $past(
      mem_en
  ) |-> mem_sel == $past(
      mem_sel
  ));

  element_gap_at_most_two :
  assert property (@(posedge clk) disable iff (!checking) mem_en |-> gap <= GAP_WIDTH'(2));

  element_count_legal :
  assert property (@(posedge clk) disable iff (!checking)
    mem_en |-> element_count <= OP_COUNT_WIDTH'(MAX_OPS));

  no_request_after_abort :
  assert property (@(posedge clk) disable iff (!checking) aborting && aborting_q |-> !mem_en);

  // ==========================================================================
  // Compare and fail record pipeline
  // ==========================================================================
  compare_follows_read :
  assert property (@(posedge clk) disable iff (!checking) cmp_valid |-> $past(
      mem_en && !mem_we, COMPARE_DEPTH
  ) && cmp_sel == $past(
      mem_sel, COMPARE_DEPTH
  ));

  read_reaches_compare :
  assert property (@(posedge clk) disable iff (!checking)
    mem_en && !mem_we |-> ##COMPARE_DEPTH cmp_valid);

  // failing bits of the read data register under compare
  logic [DATA_WIDTH-1:0] compare_word;

  always_comb begin
    compare_word = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (32'(cmp_sel) == m) begin
        compare_word = read_data[m];
      end
    end
    for (int b = 0; b < DATA_WIDTH; b++) begin
      compare_word[b] = compare_word[b] ^ expected_pattern[b%2];
    end
  end

  fail_bits_only_in_compare :
  assert property (@(posedge clk) disable iff (!checking) compare_bits != '0 |-> cmp_valid);

  fail_bits_value :
  assert property (@(posedge clk) disable iff (!checking) cmp_valid |-> compare_bits == compare_word);

  // the record register takes no reset of its own
  fail_bits_zero_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |-> compare_bits == '0);

  record_follows_compare :
  assert property (@(posedge clk) disable iff (!checking) record_valid |-> $past(cmp_valid));

  record_address :
  assert property (@(posedge clk) disable iff (!checking) record_valid |-> ra_fail_addr == $past(
      mem_addr, RECORD_DEPTH
  ));

  record_only_in_run :
  assert property (@(posedge clk) disable iff (!checking) record_valid |-> !idle);

  record_only_in_test_pass :
  assert property (@(posedge clk) disable iff (!checking) ra_fail_valid |-> !verify && record_valid);

  // the first failing bits clear by loading the compare bits, so these are zero
  no_compare_in_idle :
  assert property (@(posedge clk) disable iff (!checking) idle |-> !compare_fail);

  first_fail_is_first_record :
  assert property (@(posedge clk) disable iff (!checking) $rose(
      first_valid
  ) |-> ra_fail_valid && first_mem == ra_mem && first_addr == ra_fail_addr &&
      first_bits == ra_fail_bits);

  first_fail_before_record :
  assert property (@(posedge clk) disable iff (!checking) ra_fail_valid |-> first_valid);

  // ==========================================================================
  // Analysis handshake
  // ==========================================================================
  pass_start_drained :
  assert property (@(posedge clk) disable iff (!checking) ra_pass_start |-> !in_flight);

  pass_end_after_last_record :
  assert property (@(posedge clk) disable iff (!checking) ra_pass_end |-> !in_flight && !mem_en);

  load_after_repair_found :
  assert property (@(posedge clk) disable iff (!checking)
    ra_load |-> ra_done && ra_repairable && repair_en && !verify);

  memory_fixed_within_pass :
  assert property (@(posedge clk) disable iff (!checking) $past(
      !idle
  ) && !idle && !pass_begin |-> $stable(
      ra_mem
  ) && mem_sel == ra_mem && cmp_sel == ra_mem);

  // ==========================================================================
  // Repair stage strobes
  // ==========================================================================
  stage_strobes_exclusive :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {ra_clear, ra_load, ra_commit, ra_restore}
  ));

  stages_only_with_repair :
  assert property (@(posedge clk) disable iff (!checking) ra_clear || ra_load || ra_commit || ra_restore |-> repair_en);

  clear_with_pass_start :
  assert property (@(posedge clk) disable iff (!checking)
    ra_clear |-> ra_pass_start && !stage_open);

  clear_every_test_pass :
  assert property (@(posedge clk) disable iff (!checking) ra_pass_start && repair_en |-> ra_clear);

  strobes_after_clear :
  assert property (@(posedge clk) disable iff (!checking)
    ra_load || ra_commit || ra_restore |-> stage_open);

  commit_on_clean_finish :
  assert property (@(posedge clk) disable iff (!checking) ra_commit |-> finish && !pass_failed);

  restore_on_failed_finish_or_stop :
  assert property (@(posedge clk) disable iff (!checking)
    ra_restore |-> (finish && pass_failed) || stop_last);

  finish_closes_stage :
  assert property (@(posedge clk) disable iff (!checking)
    finish && repair_en |-> ra_commit || ra_restore);

  open_memory_fixed :
  assert property (@(posedge clk) disable iff (!checking) stage_open |-> $stable(ra_mem));

  closed_at_done :
  assert property (@(posedge clk) disable iff (!checking) done |-> !stage_open);

  // ==========================================================================
  // Run end and results
  // ==========================================================================
  done_after_drain :
  assert property (@(posedge clk) disable iff (!checking) done |-> idle && !in_flight && !mem_en);

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!checking) done |=> !done);

  results_settled :
  assert property (@(posedge clk) disable iff (!checking) idle && !start |=> $stable(
      result
  ) && $stable(
      fail_count
  ) && $stable(
      first_valid
  ) && $stable(
      first_mem
  ) && $stable(
      first_addr
  ) && $stable(
      first_bits
  ));

  first_fail_kept :
  assert property (@(posedge clk) disable iff (!checking)
    first_valid && !(idle && start) |=> first_valid && $stable(
      first_addr
  ) && $stable(
      first_bits
  ));

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_memory
    fail_count_saturates :
    assert property (@(posedge clk) disable iff (!checking)
      !(idle && start) |=> fail_count[m*MEM_FAIL_COUNT_WIDTH+:MEM_FAIL_COUNT_WIDTH]
                           >= $past(
        fail_count[m*MEM_FAIL_COUNT_WIDTH+:MEM_FAIL_COUNT_WIDTH]
    ));

    result_code_legal :
    assert property (@(posedge clk) disable iff (!checking)
      result[m*RESULT_WIDTH+:RESULT_WIDTH] <= RESULT_FAIL_AFTER_REPAIR);
  end

endmodule

bind mlb_mbist_seq mlb_mbist_seq_chk #(
  .NUM_MEMS    (NUM_MEMS),
  .ADDR_WIDTH  (ADDR_WIDTH),
  .DATA_WIDTH  (DATA_WIDTH),
  .READ_LATENCY(READ_LATENCY)
) u_mlb_mbist_seq_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .start           (mbist.start),
  .abort           (mbist.abort),
  .select          (mbist.select),
  .repair_en       (mbist.repair_en),
  .done            (mbist.done),
  .result          (mbist.result),
  .first_valid     (mbist.first_valid),
  .first_mem       (mbist.first_mem),
  .first_addr      (mbist.first_addr),
  .first_bits      (mbist.first_bits),
  .fail_count      (mbist.fail_count),
  .mem_sel         (mem.sel),
  .mem_en          (mem.en),
  .mem_we          (mem.we),
  .mem_addr        (mem.addr),
  .cmp_sel         (mem.cmp_sel),
  .cmp_valid       (mem.cmp_valid),
  .expected_pattern(mem.expected_pattern),
  .read_data       (mem.read_data),
  .compare_bits    (compare_bits),
  .ra_pass_start   (ra.pass_start),
  .ra_pass_end     (ra.pass_end),
  .ra_mem          (ra.mem),
  .ra_fail_valid   (ra.fail_valid),
  .ra_fail_addr    (ra.fail_addr),
  .ra_fail_bits    (ra.fail_bits),
  .ra_done         (ra.done),
  .ra_repairable   (ra.repairable),
  .ra_clear        (ra.clear),
  .ra_load         (ra.load),
  .ra_commit       (ra.commit),
  .ra_restore      (ra.restore),
  .idle            (state == SEQ_IDLE),
  .pass_begin      (state == SEQ_PASS),
  .in_flight       (in_flight),
  .verify          (verify),
  .compare_fail    (compare_fail),
  .record_valid    (record_valid),
  .element_count   (element_count),
  .finish          (finish),
  .pass_failed     (pass_failed),
  .stop_last       (stop_last)
);
