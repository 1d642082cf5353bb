// ============================================================================
// mlb_seq.sv : run sequencer, counters, signatures and verdict
// ============================================================================

module mlb_seq
  import mlb_pkg::*;
#(
  parameter int unsigned MAX_CHAIN_LENGTH = 1024,
  parameter bit          WINDOW_SIG_EN    = 1'b1,
  parameter bit          EDT_EN           = 1'b1
) (
  input  logic           clk,
  input  logic           rst_n,
         mlb_reg_if.seq  regs,
         mlb_dp_if.seq   dp,
         mlb_occ_if.seq  occ,
         mlb_edt_if.seq  edt,
         mlb_wrap_if.seq wrap,
  output logic           quiesce_req,
  output logic           core_reset_req,
  output logic           lbist_pass,
  output logic           lbist_fail
);

  typedef enum logic [3:0] {
    SEQ_RELEASE_ACK,
    SEQ_RELEASE_DROP,
    SEQ_RELEASE_LOW,
    SEQ_IDLE,
    SEQ_CHECK,
    SEQ_QUIESCE,
    SEQ_QUIESCE_LOW,
    SEQ_ENTRY,
    SEQ_ROTATE,
    SEQ_PATTERN,
    SEQ_FINAL_ROTATE,
    SEQ_STOP
  } seq_state_e;

  seq_state_e                           state;
  seq_state_e                           state_next;

  logic       [  SHIFT_COUNT_WIDTH-1:0] shift_left;
  logic       [PATTERN_COUNT_WIDTH-1:0] pattern_left;
  logic       [ WINDOW_INDEX_WIDTH-1:0] window;
  logic       [ WINDOW_INDEX_WIDTH-1:0] rotate_left;
  logic       [ WINDOW_INDEX_WIDTH-1:0] rotate_amount;
  logic       [ WINDOW_INDEX_WIDTH-1:0] window_final;

  logic                                 first_load;
  logic                                 compare_load;
  logic                                 final_load;
  logic                                 reload_load;
  logic                                 window_match;
  logic                                 armed;
  logic                                 set_pending;
  logic                                 end_abort;
  logic                                 end_seed_error;
  logic                                 edt_run;
  logic                                 isolate;
  logic                                 reset_answered;
  logic                                 done_event;
  logic       [  STATUS_CODE_WIDTH-1:0] code;
  logic       [    NUM_WINDOWS_MAX-1:0] fail_map;
  logic       [ WINDOW_INDEX_WIDTH-1:0] first_fail;

  logic       [  STATUS_CODE_WIDTH-1:0] check_code;
  logic                                 check_fail;
  logic                                 in_pattern;
  logic                                 shift_done;
  logic                                 load_done;
  logic                                 window_end;
  logic                                 window_last;
  logic                                 boundary_wait;
  logic                                 boundary_take;
  logic                                 seed_error;
  logic                                 first_issue;
  logic                                 next_issue;
  logic                                 load_issue;
  logic                                 window_issue;
  logic                                 compare_update;
  logic                                 fail_record;
  logic                                 mask_take;
  logic                                 rotating;
  logic                                 finish;
  logic                                 any_fail;
  logic                                 ring_push;
  logic                                 ring_pop;
  logic                                 ring_shift;
  logic       [         MISR_WIDTH-1:0] ring_tail;
  logic       [         MISR_WIDTH-1:0] ring_head;
  logic       [         MISR_WIDTH-1:0] reference;
  logic       [ WINDOW_INDEX_WIDTH-1:0] fail_index;

  // ==========================================================================
  // Configuration check
  // ==========================================================================
  // later checks override earlier ones, so the lowest code is reported
  always_comb begin
    check_code = CODE_NONE;
    if (EDT_EN == 1'b0 && regs.mode == MODE_EDT) begin
      check_code = CODE_ERR_MODE;
    end
    if (regs.settle == '0 || regs.settle > SETTLE_WIDTH'(SETTLE_MAX)) begin
      check_code = CODE_ERR_SETTLE;
    end
    if (regs.window_patterns == '0) begin
      check_code = CODE_ERR_WINDOW_PATTERNS;
    end
    if (regs.window_count == '0 || regs.window_count > WINDOW_COUNT_WIDTH'(NUM_WINDOWS_MAX)) begin
      check_code = CODE_ERR_WINDOW_COUNT;
    end
    if (regs.chain_length == '0 || regs.chain_length > SHIFT_COUNT_WIDTH'(MAX_CHAIN_LENGTH)) begin
      check_code = CODE_ERR_CHAIN_LENGTH;
    end
    if (regs.mode == MODE_LBIST && dp.seed_zero) begin
      check_code = CODE_ERR_ZERO_SEED;
    end
  end

  assign check_fail = (check_code != CODE_NONE);

  // ==========================================================================
  // Pattern loop decisions
  // ==========================================================================
  assign in_pattern = (state == SEQ_PATTERN);
  assign shift_done = (shift_left == '0);
  assign load_done = occ.step && shift_done;
  assign window_end = (pattern_left == '0);
  assign window_final = regs.window_count[WINDOW_INDEX_WIDTH-1:0] - 1'b1;
  assign window_last = (window == window_final);
  assign rotate_amount = '0 - regs.window_count[WINDOW_INDEX_WIDTH-1:0];
  assign rotating = (rotate_left != '0);

  // a boundary with RELOAD takes SEED and MASK_NEXT together, once
  assign boundary_wait = window_end && !window_last && regs.reload && !armed;
  assign boundary_take = window_end && !window_last && regs.reload && armed;
  assign seed_error = boundary_take && !edt_run && dp.seed_zero;

  assign first_issue   = (state == SEQ_ROTATE) && !regs.abort && !rotating && occ.ready
                         && (!edt_run || edt.aligned);
  assign next_issue = in_pattern && !regs.abort && occ.ready && !boundary_wait && !seed_error;
  assign load_issue = first_issue || next_issue;
  assign window_issue = first_issue || (next_issue && window_end);

  assign compare_update = in_pattern && load_done && compare_load;
  assign fail_record = compare_update && (WINDOW_SIG_EN || final_load);
  assign mask_take = in_pattern && load_done && reload_load;
  assign finish = (state == SEQ_QUIESCE_LOW) && !regs.quiesce_ack;
  assign any_fail = (fail_map != '0);

  // ==========================================================================
  // Run state machine
  // ==========================================================================
  always_comb begin
    state_next = state;

    unique case (state)
      SEQ_RELEASE_ACK: begin
        if (reset_answered) begin
          state_next = SEQ_RELEASE_DROP;
        end
      end

      SEQ_RELEASE_DROP: begin
        state_next = SEQ_RELEASE_LOW;
      end

      // after rst_n quiesce_req is already low, and the release waits for
      // the acknowledge of a request from before the reset to fall
      SEQ_RELEASE_LOW: begin
        if (!regs.core_reset_ack) begin
          if (quiesce_req) begin
            state_next = SEQ_QUIESCE_LOW;
          end else if (!regs.quiesce_ack) begin
            state_next = SEQ_IDLE;
          end
        end
      end

      SEQ_IDLE: begin
        if (regs.start) begin
          state_next = SEQ_CHECK;
        end
      end

      SEQ_CHECK: begin
        state_next = (check_fail || regs.abort) ? SEQ_IDLE : SEQ_QUIESCE;
      end

      SEQ_QUIESCE: begin
        if (regs.quiesce_ack) begin
          state_next = (end_abort || regs.abort) ? SEQ_QUIESCE_LOW : SEQ_ENTRY;
        end
      end

      SEQ_QUIESCE_LOW: begin
        if (!regs.quiesce_ack) begin
          state_next = SEQ_IDLE;
        end
      end

      SEQ_ENTRY: begin
        state_next = regs.abort ? SEQ_STOP : SEQ_ROTATE;
      end

      SEQ_ROTATE: begin
        if (regs.abort) begin
          state_next = SEQ_STOP;
        end else if (first_issue) begin
          state_next = SEQ_PATTERN;
        end
      end

      SEQ_PATTERN: begin
        if (regs.abort || (occ.ready && seed_error)) begin
          state_next = SEQ_STOP;
        end else if (load_done && final_load) begin
          state_next = SEQ_FINAL_ROTATE;
        end
      end

      SEQ_FINAL_ROTATE: begin
        if (!rotating) begin
          state_next = SEQ_STOP;
        end
      end

      SEQ_STOP: begin
        if (occ.free) begin
          state_next = SEQ_RELEASE_ACK;
        end
      end

      default: begin
        state_next = SEQ_RELEASE_ACK;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEQ_RELEASE_ACK;
    end else begin
      state <= state_next;
    end
  end

  // ==========================================================================
  // Handshakes and isolation
  // ==========================================================================
  // An acknowledge that is high while core_reset_req is low answers an
  // earlier request. In reset and in the release the request therefore
  // rises only with the acknowledge low, and only a high request takes it.
  assign reset_answered = core_reset_req && regs.core_reset_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiesce_req    <= 1'b0;
      core_reset_req <= core_reset_req || !regs.core_reset_ack;
      isolate        <= 1'b1;
      edt_run        <= 1'b0;
    end else begin
      if (state == SEQ_CHECK && !check_fail && !regs.abort) begin
        quiesce_req <= 1'b1;
      end
      if ((state == SEQ_QUIESCE && state_next == SEQ_QUIESCE_LOW)
          || (state == SEQ_RELEASE_LOW && state_next == SEQ_QUIESCE_LOW)) begin
        quiesce_req <= 1'b0;
      end

      if ((state == SEQ_STOP && occ.free) || (state == SEQ_RELEASE_ACK && !regs.core_reset_ack)) begin
        core_reset_req <= 1'b1;
      end
      if (state == SEQ_RELEASE_DROP) begin
        core_reset_req <= 1'b0;
      end

      if (state == SEQ_QUIESCE && state_next == SEQ_ENTRY) begin
        isolate <= 1'b1;
        edt_run <= EDT_EN && (regs.mode == MODE_EDT);
      end
      if (state == SEQ_RELEASE_ACK && reset_answered) begin
        isolate <= 1'b0;
        edt_run <= 1'b0;
      end
    end
  end

  assign wrap.isolate = isolate;
  assign edt.active = edt_run;
  assign dp.edt_mode = edt_run;

  // ==========================================================================
  // Clock controller requests
  // ==========================================================================
  assign occ.run        = (state == SEQ_ENTRY) || (state == SEQ_ROTATE) || in_pattern
                          || (state == SEQ_FINAL_ROTATE);
  assign occ.load = load_issue;
  assign occ.active = (state != SEQ_IDLE) && (state_next != SEQ_IDLE);
  assign occ.last_shift = shift_done;
  assign occ.capture = !final_load;

  // ==========================================================================
  // Counters
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_left   <= '0;
      pattern_left <= '0;
      window       <= '0;
      rotate_left  <= '0;
    end else begin
      if (load_issue) begin
        shift_left <= regs.chain_length;
      end else if (occ.sample && !shift_done) begin
        shift_left <= shift_left - 1'b1;
      end

      if (window_issue) begin
        pattern_left <= regs.window_patterns;
      end else if (in_pattern && load_done && !window_end) begin
        pattern_left <= pattern_left - 1'b1;
      end

      if (state == SEQ_ENTRY) begin
        window <= '0;
      end else if (compare_update && !final_load) begin
        window <= window + 1'b1;
      end

      if ((state == SEQ_ENTRY) || (in_pattern && load_done && final_load)) begin
        rotate_left <= WINDOW_SIG_EN ? rotate_amount : '0;
      end else if ((state == SEQ_ROTATE && regs.abort) || state == SEQ_STOP) begin
        rotate_left <= '0;
      end else if (rotating && (state == SEQ_ROTATE || state == SEQ_FINAL_ROTATE)) begin
        rotate_left <= rotate_left - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Load flags
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_load   <= 1'b0;
      compare_load <= 1'b0;
      final_load   <= 1'b0;
      reload_load  <= 1'b0;
    end else begin
      if (state == SEQ_ENTRY) begin
        first_load <= 1'b1;
      end else if (load_done) begin
        first_load <= 1'b0;
      end

      if (load_issue) begin
        compare_load <= next_issue && window_end;
        final_load   <= next_issue && window_end && window_last;
        reload_load  <= next_issue && boundary_take;
      end else if (load_done) begin
        compare_load <= 1'b0;
        reload_load  <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Datapath strobes
  // ==========================================================================
  assign dp.prpg_load   = (state == SEQ_ENTRY) || (next_issue && boundary_take && !edt_run);
  assign dp.prpg_step   = occ.step;
  assign dp.misr_sample = occ.sample && !first_load;
  assign dp.misr_clear  = (state == SEQ_ENTRY) || (WINDOW_SIG_EN && compare_update);
  assign dp.mask_load   = (state == SEQ_ENTRY) || mask_take;
  assign edt.shift_tick = occ.step && edt_run;

  // ==========================================================================
  // Next-window set and ARM
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed       <= 1'b0;
      set_pending <= 1'b0;
    end else begin
      if (mask_take || finish || state == SEQ_IDLE) begin
        armed <= 1'b0;
      end else if (regs.arm) begin
        armed <= 1'b1;
      end

      if (state == SEQ_IDLE && regs.start) begin
        set_pending <= 1'b1;
      end else if (state == SEQ_ENTRY || state_next == SEQ_IDLE) begin
        set_pending <= 1'b0;
      end
    end
  end

  assign regs.armed        = armed;
  assign regs.set_held     = armed || set_pending;
  assign regs.reload_event = dp.mask_load;

  // ==========================================================================
  // Signature compare
  // ==========================================================================
  // The difference is compared with === so that an unknown MISR or reference
  // bit is a mismatch in four-state simulation, also after elaboration into
  // multiplexers. Synthesis treats the operator as ==.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_match <= 1'b0;
    end else if ((dp.misr ^ reference) === '0) begin
      window_match <= 1'b1;
    end else begin
      window_match <= 1'b0;
    end
  end

  assign ring_push  = regs.ring_push && (state == SEQ_IDLE);
  assign ring_pop   = regs.ring_pop && (state == SEQ_IDLE);
  assign ring_shift = ring_push || ring_pop || compare_update || rotating;

  always_comb begin
    if (ring_push) begin
      ring_tail = regs.ring_wdata;
    end else if (compare_update) begin
      ring_tail = dp.misr;
    end else begin
      ring_tail = ring_head;
    end
  end

  if (WINDOW_SIG_EN) begin : g_ring
    mlb_sig_ring u_ring (
      .clk  (clk),
      .shift(ring_shift),
      .tail (ring_tail),
      .head (ring_head)
    );

    assign reference  = ring_head;
    assign fail_index = window;

    // EXPECTED exists only in builds without the ring
    logic unused_expected;
    assign unused_expected = ^regs.expected;
  end else begin : g_no_ring
    // ring removed, the final signature is compared with EXPECTED
    assign ring_head  = '0;
    assign reference  = regs.expected;
    assign fail_index = '0;

    // the ring controls have no load in this build
    logic unused_ring;
    assign unused_ring = ^{ring_shift, ring_tail, window};
  end

  assign regs.ring_head = ring_head;

  // ==========================================================================
  // Verdict
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_abort      <= 1'b0;
      end_seed_error <= 1'b0;
      fail_map       <= '0;
      first_fail     <= '0;
      code           <= CODE_NONE;
      lbist_pass     <= 1'b0;
      lbist_fail     <= 1'b0;
    end else begin
      if (state == SEQ_IDLE && regs.start) begin
        end_abort      <= 1'b0;
        end_seed_error <= 1'b0;
        fail_map       <= '0;
        first_fail     <= '0;
        code           <= CODE_NONE;
        lbist_pass     <= 1'b0;
        lbist_fail     <= 1'b0;
      end

      if (state == SEQ_CHECK && check_fail) begin
        code <= check_code;
      end else if (state == SEQ_CHECK && regs.abort) begin
        code <= CODE_ABORTED;
      end

      if (regs.abort && (state == SEQ_QUIESCE || state == SEQ_ENTRY || state == SEQ_ROTATE
                         || in_pattern)) begin
        end_abort <= 1'b1;
      end
      if (in_pattern && occ.ready && seed_error && !regs.abort) begin
        end_seed_error <= 1'b1;
      end

      if (fail_record && !window_match) begin
        fail_map[fail_index] <= 1'b1;
        if (!any_fail) begin
          first_fail <= fail_index;
        end
      end

      if (finish) begin
        if (end_seed_error) begin
          code <= CODE_ERR_ZERO_SEED;
        end else if (end_abort) begin
          code <= CODE_ABORTED;
        end else if (any_fail) begin
          code       <= CODE_FAIL;
          lbist_fail <= 1'b1;
        end else begin
          code       <= CODE_PASS;
          lbist_pass <= 1'b1;
        end
      end
    end
  end

  // DONE is a register in mlb_regs, so the event leads the verdict flops by
  // one cycle and both become visible at the same edge
  assign done_event      = finish || (state == SEQ_CHECK && (check_fail || regs.abort));

  assign regs.idle       = (state == SEQ_IDLE);
  assign regs.done_event = done_event;
  assign regs.code       = code;
  assign regs.pass       = lbist_pass;
  assign regs.fail       = lbist_fail;
  assign regs.fail_map   = fail_map;
  assign regs.first_fail = first_fail;

endmodule
