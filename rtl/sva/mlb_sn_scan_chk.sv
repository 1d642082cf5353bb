// ============================================================================
// mlb_sn_scan_chk.sv : scan host acceptance, spacing and counter assertions
// ============================================================================

module mlb_sn_scan_chk
  import mlb_sn_pkg::*;
#(
  parameter int unsigned BUS_WIDTH    = 16,
  parameter int unsigned NUM_CHANNELS = 8
) (
  input logic clk,
  input logic rst_n,

  // register file
  input logic                          scan_enabled,
  input logic                          scan_active,
  input logic                          clear,
  input logic                          mode,
  input logic [      SETTLE_WIDTH-1:0] settle,
  input logic [SLICE_OFFSET_WIDTH-1:0] slice_offset,

  // link
  input logic                          start,
  input logic                          word_valid,
  input logic                          last,
  input logic [PACKET_WORDS_WIDTH-1:0] word_index,
  input logic [         BUS_WIDTH-1:0] unload_mask,

  // scan host state
  input logic                    first_word,
  input logic                    word_take,
  input logic                    tails_load,
  input logic                    overrun_seen,
  input logic                    occ_busy,
  input logic [NUM_CHANNELS-1:0] core_scan_in,

  // requests and events
  input logic done,
  input logic shift_capture,
  input logic fail_event,
  input logic overrun_event,

  // counters and first-fail record
  input logic [    SCAN_PACKET_WIDTH-1:0] packets,
  input logic [SCAN_FAIL_COUNT_WIDTH-1:0] fail_count,
  input logic [    SCAN_PACKET_WIDTH-1:0] first_fail,
  input logic [         NUM_CHANNELS-1:0] fail_channels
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
  // Reference of the acceptance rule
  // ==========================================================================
  localparam int unsigned GAP_WIDTH = 4;
  localparam int unsigned READY_AFTER_ACTIVE = 2;

  localparam logic [GAP_WIDTH-1:0] GAP_SATURATED = '1;

  logic                             framed;
  logic [   PACKET_WORDS_WIDTH-1:0] next_index;
  logic [            GAP_WIDTH-1:0] since_shift;
  logic [            GAP_WIDTH-1:0] required_gap;
  logic [                      1:0] active_run;
  logic                             stopped;
  logic                             may_take;
  logic                             overrun_expected;
  logic                             overrun_due;
  logic                             shift_seen;
  logic [    SCAN_PACKET_WIDTH-1:0] expected_packets;
  logic [SCAN_FAIL_COUNT_WIDTH-1:0] expected_fails;

  // SCAN_READY two edges after scan_active rose, and outside the spacing window
  assign may_take = scan_enabled && !stopped && active_run >= 2'(READY_AFTER_ACTIVE)
      && since_shift >= required_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed           <= 1'b0;
      next_index       <= '0;
      since_shift      <= GAP_SATURATED;
      required_gap     <= GAP_WIDTH'(SHIFT_GAP);
      active_run       <= '0;
      stopped          <= 1'b0;
      overrun_expected <= 1'b0;
      overrun_due      <= 1'b0;
      shift_seen       <= 1'b0;
      expected_packets <= '0;
      expected_fails   <= '0;
    end else begin
      shift_seen  <= done;
      overrun_due <= word_valid && last && overrun_expected;

      if (start) begin
        framed     <= 1'b1;
        next_index <= '0;
      end else if (word_valid) begin
        next_index <= word_index + 1'b1;
      end

      if (done) begin
        since_shift <= GAP_WIDTH'(1);
        required_gap <= shift_capture ? GAP_WIDTH'(settle) + GAP_WIDTH'(CAPTURE_GAP_BASE)
            : GAP_WIDTH'(SHIFT_GAP);
      end else if (since_shift != GAP_SATURATED) begin
        since_shift <= since_shift + 1'b1;
      end

      if (!scan_active) begin
        active_run <= '0;
      end else if (active_run != '1) begin
        active_run <= active_run + 1'b1;
      end

      if (clear) begin
        stopped <= 1'b0;
      end else if (overrun_event) begin
        stopped <= 1'b1;
      end

      // a first slice word of an enabled host that may not take it
      if (start || (word_valid && last)) begin
        overrun_expected <= 1'b0;
      end else if (word_valid && first_word) begin
        overrun_expected <= scan_enabled && !stopped && !may_take;
      end

      if (clear) begin
        expected_packets <= '0;
        expected_fails   <= '0;
      end else if (shift_seen) begin
        if (expected_packets != '1) begin
          expected_packets <= expected_packets + 1'b1;
        end
        if (fail_event && expected_fails != '1) begin
          expected_fails <= expected_fails + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Link words
  // ==========================================================================
  last_is_a_word :
  assert property (@(posedge clk) disable iff (!checking) last |-> word_valid);

  start_is_not_a_word :
  assert property (@(posedge clk) disable iff (!checking) start |-> !word_valid);

  word_index_follows_start :
  assert property (@(posedge clk) disable iff (!checking)
    framed && word_valid |-> word_index == next_index);

  // ==========================================================================
  // Slice acceptance, spacing and overrun
  // ==========================================================================
  take_by_rule :
  assert property (@(posedge clk) disable iff (!checking)
    word_valid && first_word |-> word_take == may_take);

  overrun_by_rule :
  assert property (@(posedge clk) disable iff (!checking) overrun_event == (overrun_due || $past(
      word_valid && first_word && last && scan_enabled && !stopped && !may_take
  )));

  overrun_stops_host :
  assert property (@(posedge clk) disable iff (!checking) overrun_seen == stopped);

  shift_needs_host :
  assert property (@(posedge clk) disable iff (!checking) done |-> scan_active && !occ_busy);

  no_slice_word_in_load :
  assert property (@(posedge clk) disable iff (!checking) tails_load |-> !word_take);

  scan_in_changes_on_shift :
  assert property (@(posedge clk) disable iff (!checking) !done |=> $stable(core_scan_in));

  // ==========================================================================
  // Unload insertion
  // ==========================================================================
  mask_only_on_taken_words :
  assert property (@(posedge clk) disable iff (!checking)
    unload_mask != '0 |-> word_take && mode == MODE_UNLOAD);

  // ==========================================================================
  // Counters and first-fail record
  // ==========================================================================
  packets_count_at_next_edge :
  assert property (@(posedge clk) disable iff (!checking) packets == expected_packets);

  fails_count_failing_shifts :
  assert property (@(posedge clk) disable iff (!checking) fail_count == expected_fails);

  fail_event_after_shift_or_overrun :
  assert property (@(posedge clk) disable iff (!checking)
    fail_event |-> shift_seen || overrun_event);

  clear_empties :
  assert property (@(posedge clk) disable iff (!checking)
    clear |=> packets == '0 && fail_count == '0 && !overrun_seen);

  // the first-fail record clears one edge later, before any READ samples it
  clear_empties_record :
  assert property (@(posedge clk) disable iff (!checking)
    clear ##1 1 |=> first_fail == '0 && fail_channels == '0);

  offset_in_payload :
  assert property (@(posedge clk) disable iff (!checking)
    scan_enabled |-> 32'(slice_offset) < 32'(BUS_WIDTH) << PACKET_WORDS_WIDTH);

  fails_within_packets :
  assert property (@(posedge clk) disable iff (!checking) 32'(fail_count) <= 32'(packets));

  first_fail_before_count :
  assert property (@(posedge clk) disable iff (!checking)
    fail_count != '0 |-> first_fail < packets || packets == '1);

  first_fail_frozen :
  assert property (@(posedge clk) disable iff (!checking) fail_count != '0 && !clear |=> $stable(
      first_fail
  ) && $stable(
      fail_channels
  ));

  fail_vector_recorded :
  assert property (@(posedge clk) disable iff (!checking)
    fail_count == '0 && !clear && shift_seen && fail_event |=> fail_channels != '0);

endmodule

bind mlb_sn_scan mlb_sn_scan_chk #(
  .BUS_WIDTH   (BUS_WIDTH),
  .NUM_CHANNELS(NUM_CHANNELS)
) u_mlb_sn_scan_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .scan_enabled (cfg.scan_enabled),
  .scan_active  (cfg.scan_active),
  .clear        (cfg.clear),
  .mode         (cfg.mode),
  .settle       (cfg.settle),
  .slice_offset (cfg.slice_offset),
  .start        (link.start),
  .word_valid   (link.word_valid),
  .last         (link.last),
  .word_index   (link.word_index),
  .unload_mask  (link.unload_mask),
  .first_word   (first_word),
  .word_take    (word_take),
  .tails_load   (tails_load),
  .overrun_seen (overrun_seen),
  .occ_busy     (occ.busy),
  .core_scan_in (core_scan_in),
  .done         (done),
  .shift_capture(occ.capture),
  .fail_event   (cfg.fail_event),
  .overrun_event(cfg.overrun_event),
  .packets      (packets),
  .fail_count   (fail_count),
  .first_fail   (first_fail),
  .fail_channels(fail_channels)
);
