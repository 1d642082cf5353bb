// ============================================================================
// mlb_sn_scan.sv : scan host slices, unload, compare and counters
// ============================================================================

module mlb_sn_scan
  import mlb_sn_pkg::*;
#(
  parameter int unsigned BUS_WIDTH    = 16,
  parameter int unsigned NUM_CHANNELS = 8
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
         mlb_sn_cfg_if.scan                     cfg,
         mlb_sn_scan_if.scan                    link,
         mlb_sn_occ_if.scan                     occ,
  output logic               [NUM_CHANNELS-1:0] core_scan_in,
  input  logic               [NUM_CHANNELS-1:0] core_scan_out
);

  localparam int unsigned WORD_BIT_WIDTH = $clog2(BUS_WIDTH);
  localparam int unsigned POSITION_WIDTH = SLICE_OFFSET_WIDTH - WORD_BIT_WIDTH;
  localparam int unsigned OFFSET_DIGITS = (WORD_BIT_WIDTH + 1) / 2;
  localparam int unsigned SLICE_BITS = 3 * NUM_CHANNELS;
  localparam int unsigned SLICE_WORDS = (SLICE_BITS + BUS_WIDTH - 1) / BUS_WIDTH + 1;
  localparam int unsigned TAIL_CHUNKS = (NUM_CHANNELS + BUS_WIDTH - 1) / BUS_WIDTH;
  localparam int unsigned CHUNK_INDEX_WIDTH = $clog2(TAIL_CHUNKS);
  localparam int unsigned TAIL_SLOT_BITS = (1 << CHUNK_INDEX_WIDTH) * BUS_WIDTH;

  // slice words that can hold unload bits
  localparam int unsigned UNLOAD_WORDS = (BUS_WIDTH + NUM_CHANNELS - 2) / BUS_WIDTH + 1;

  // slice layout in COMPARE mode
  localparam int unsigned EXPECT_BASE = NUM_CHANNELS;
  localparam int unsigned CARE_BASE = 2 * NUM_CHANNELS;

  function automatic logic [BUS_WIDTH-1:0] reverse(input logic [BUS_WIDTH-1:0] value);
    logic [BUS_WIDTH-1:0] result;
    for (int unsigned b = 0; b < BUS_WIDTH; b++) begin
      result[b] = value[BUS_WIDTH-1-b];
    end
    return result;
  endfunction

  // offset thermometer bit, one for a threshold at or below zero
  function automatic logic at_least(input logic [WORD_BIT_WIDTH-1:0] value, input int threshold);
    return (threshold <= 0) || (threshold < int'(BUS_WIDTH) && int'(value) >= threshold);
  endfunction

  // logarithmic rotation toward bit 0, one mux stage per amount bit
  function automatic logic [BUS_WIDTH-1:0] rotate_down(input logic [BUS_WIDTH-1:0] value,
                                                       input logic [WORD_BIT_WIDTH-1:0] amount);
    logic [BUS_WIDTH-1:0] result;
    result = value;
    for (int unsigned stage = 0; stage < WORD_BIT_WIDTH; stage++) begin
      if (amount[stage]) begin
        result = BUS_WIDTH'({result, result} >> (1 << stage));
      end
    end
    return result;
  endfunction

  // rotation toward bit 0 by one-hot digit selects, one AND-OR stage per digit
  function automatic logic [BUS_WIDTH-1:0] rotate_by_digits(
      input logic [BUS_WIDTH-1:0] value, input logic [4*OFFSET_DIGITS-1:0] digit_select);
    logic [BUS_WIDTH-1:0] result;
    logic [BUS_WIDTH-1:0] stage_result;
    result = value;
    for (int unsigned digit = 0; digit < OFFSET_DIGITS; digit++) begin
      stage_result = '0;
      for (int unsigned step = 0; step < 4; step++) begin
        if ((step << (2 * digit)) < BUS_WIDTH) begin
          stage_result |= {BUS_WIDTH{digit_select[4*digit+step]}}
              & BUS_WIDTH'({result, result} >> (step << (2 * digit)));
        end
      end
      result = stage_result;
    end
    return result;
  endfunction

  logic [       WORD_BIT_WIDTH-1:0] bit_offset;
  logic [       WORD_BIT_WIDTH-1:0] bit_offset_inverse;
  logic [      4*OFFSET_DIGITS-1:0] offset_select;
  logic [       POSITION_WIDTH-1:0] word_offset;
  logic [            BUS_WIDTH-1:0] wrap;
  logic [            BUS_WIDTH-1:0] stay;

  logic [          SLICE_WORDS-1:0] slice_word;
  logic [          SLICE_WORDS-1:1] slice_later;
  logic [          SLICE_WORDS-1:0] slice_take;
  logic                             slice_keep;

  logic                             active_seen;
  logic                             busy_seen;
  logic                             overrun_seen;
  logic                             taking;
  logic                             overrun_pending;
  logic                             capture;
  logic                             tails_valid;
  logic                             ready;
  logic                             blocked;
  logic                             first_word;
  logic                             take_first;
  logic                             overrun_first;
  logic                             taking_now;
  logic                             overrun_now;
  logic                             word_take;
  logic                             done;
  logic                             counted;
  logic                             overrun_flagged;
  logic                             failing;

  logic [            BUS_WIDTH-1:0] rotate_in;
  logic [            BUS_WIDTH-1:0] word_rotated;
  logic [         NUM_CHANNELS-1:0] scan_in_slice;
  logic [         NUM_CHANNELS-1:0] scan_in_next;
  logic [         NUM_CHANNELS-1:0] fail_slice;
  logic [         NUM_CHANNELS-1:0] expect_next;
  logic [         NUM_CHANNELS-1:0] fail_next;

  logic                             tails_load;
  logic [            BUS_WIDTH-1:0] unload_bits;
  logic                             unload_take;
  logic [            BUS_WIDTH-1:0] unload_mask;

  logic                             shift_clk;
  logic                             record_clk;
  logic                             record_load;
  logic                             record_clear;
  logic                             counters_zero;
  logic                             recorded;
  logic                             packets_clk;
  logic                             fails_clk;
  logic [    SCAN_PACKET_WIDTH-1:0] packets;
  logic [SCAN_FAIL_COUNT_WIDTH-1:0] fail_count;
  logic [    SCAN_PACKET_WIDTH-1:0] packets_carry;
  logic [SCAN_FAIL_COUNT_WIDTH-1:0] fails_carry;
  logic [    SCAN_PACKET_WIDTH-1:0] first_fail;
  logic [         NUM_CHANNELS-1:0] fail_channels;

  // ==========================================================================
  // Slice position
  // ==========================================================================
  // The bit offset is copied in both polarities and as one-hot selects of
  // its 2-bit digits, so that the rotator and the word choices map to plain
  // AND-OR cells, with no select inverted inside them. The offset changes
  // only while the host is disabled, and the entry takes more than one
  // cycle, so no copy is stale when it is used.
  always_ff @(posedge clk) begin
    bit_offset         <= cfg.slice_offset[WORD_BIT_WIDTH-1:0];
    bit_offset_inverse <= ~cfg.slice_offset[WORD_BIT_WIDTH-1:0];
  end

  for (genvar digit = 0; digit < OFFSET_DIGITS; digit++) begin : g_digit
    localparam int unsigned DIGIT_WIDTH = (2 * digit + 2 <= WORD_BIT_WIDTH) ? 2 : 1;

    always_ff @(posedge clk) begin
      offset_select[4*digit+:4] <= 4'(1) << cfg.slice_offset[2*digit+:DIGIT_WIDTH];
    end
  end

  assign word_offset = cfg.slice_offset[SLICE_OFFSET_WIDTH-1:WORD_BIT_WIDTH];

  // Slice bit j of a word group comes from the next word where wrap[j] is
  // set and from its own word where stay[j] is set.
  for (genvar j = 0; j < BUS_WIDTH; j++) begin : g_wrap
    assign wrap[j] = at_least(bit_offset, BUS_WIDTH - j);
    assign stay[j] = at_least(bit_offset_inverse, j);
  end

  // The offset bits above the word offset are zero, because a slice outside
  // the payload is refused. Later slice words follow the first through a
  // shift register.
  assign slice_word[0]               = (link.word_index == word_offset[PACKET_WORDS_WIDTH-1:0]);
  assign slice_word[SLICE_WORDS-1:1] = slice_later;

  if (POSITION_WIDTH > PACKET_WORDS_WIDTH) begin : g_offset_high
    logic unused_offset;

    assign unused_offset = ^word_offset[POSITION_WIDTH-1:PACKET_WORDS_WIDTH];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.start) begin
      slice_later <= '0;
    end else if (link.word_valid) begin
      slice_later <= slice_word[SLICE_WORDS-2:0];
    end
  end

  // ==========================================================================
  // Slice acceptance
  // ==========================================================================
  // ready follows STATUS.SCAN_READY, which rises two edges after
  // scan_active, once the scan-out register holds the tails. A first slice
  // word while the host is enabled but not ready, in the entry or inside the
  // spacing window, is an overrun.
  assign ready = cfg.scan_enabled && tails_valid && !overrun_seen;
  assign blocked = occ.busy || busy_seen;
  assign first_word = slice_word[0];
  assign take_first = ready && !blocked;
  assign overrun_first = cfg.scan_enabled && !overrun_seen && !take_first;
  assign taking_now = first_word ? take_first : taking;
  assign word_take = link.word_valid && taking_now;
  assign done = word_take && link.last && cfg.scan_active;
  assign overrun_now = link.word_valid && link.last
      && (first_word ? overrun_first : overrun_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_seen     <= 1'b0;
      tails_valid     <= 1'b0;
      busy_seen       <= 1'b0;
      taking          <= 1'b0;
      overrun_pending <= 1'b0;
    end else begin
      active_seen <= cfg.scan_active;
      tails_valid <= active_seen && cfg.scan_active;
      busy_seen   <= occ.busy;
      if (link.start || !cfg.scan_active || (link.word_valid && link.last)) begin
        taking <= 1'b0;
      end else if (link.word_valid && first_word) begin
        taking <= take_first;
      end

      // An overrun clears on a disable, not while scan_active is low, which
      // it is for the whole quiesce wait of the entry.
      if (link.start || !cfg.scan_enabled || (link.word_valid && link.last)) begin
        overrun_pending <= 1'b0;
      end else if (link.word_valid && first_word) begin
        overrun_pending <= overrun_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link.start) begin
      capture <= link.capture;
    end
  end

  assign occ.shift   = done;
  assign occ.capture = capture;
  assign cfg.busy    = done || occ.busy;

  // ==========================================================================
  // Slice extraction
  // ==========================================================================
  // Both slice registers clear with the header and then take every bit from
  // its own word only, so a bit ORs into a zero and needs no hold mux. An
  // expected bit is folded with its tail on arrival and the care bit, which
  // never arrives before it, masks the result. The core clock is stopped
  // from the reload to the slice's own shift pulse, so core_scan_out holds
  // the loaded tails while the slice arrives.
  assign slice_take  = {SLICE_WORDS{word_take}} & slice_word;
  assign slice_keep  = !link.start;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    localparam int unsigned SCAN_IN_BIT = c;
    localparam int unsigned EXPECT_BIT = EXPECT_BASE + c;
    localparam int unsigned CARE_BIT = CARE_BASE + c;

    logic scan_in_hit;
    logic expect_hit;
    logic care_hit;

    assign scan_in_hit = (stay[SCAN_IN_BIT%BUS_WIDTH] && slice_take[SCAN_IN_BIT/BUS_WIDTH])
        || (wrap[SCAN_IN_BIT%BUS_WIDTH] && slice_take[SCAN_IN_BIT/BUS_WIDTH+1]);
    assign expect_hit = (stay[EXPECT_BIT%BUS_WIDTH] && slice_take[EXPECT_BIT/BUS_WIDTH])
        || (wrap[EXPECT_BIT%BUS_WIDTH] && slice_take[EXPECT_BIT/BUS_WIDTH+1]);
    assign care_hit = (stay[CARE_BIT%BUS_WIDTH] && slice_take[CARE_BIT/BUS_WIDTH])
        || (wrap[CARE_BIT%BUS_WIDTH] && slice_take[CARE_BIT/BUS_WIDTH+1]);

    assign scan_in_next[c] = (slice_keep && scan_in_slice[c])
        || (scan_in_hit && word_rotated[SCAN_IN_BIT%BUS_WIDTH]);
    assign expect_next[c] = (slice_keep && fail_slice[c])
        || (expect_hit && (word_rotated[EXPECT_BIT%BUS_WIDTH] ^ core_scan_out[c]));
    assign fail_next[c] = expect_next[c] && (word_rotated[CARE_BIT%BUS_WIDTH] || !care_hit);
  end

  always_ff @(posedge clk) begin
    scan_in_slice <= scan_in_next;
    fail_slice    <= fail_next;
  end

  // Registers that load on a rare enable sit behind their own clock gate,
  // which costs less than a hold mux per bit. Reset opens the gate.
  mlb_clock_gate u_shift_gate (
    .clk_i   (clk),
    .enable_i(!rst_n || done),
    .clk_o   (shift_clk)
  );

  always_ff @(posedge shift_clk) begin
    core_scan_in <= {NUM_CHANNELS{rst_n}} & scan_in_next;
  end

  // ==========================================================================
  // Scan-out register and unload bits
  // ==========================================================================
  // The tails load once at entry, in the first cycle of scan_active, and
  // after every pulse sequence. No slice word is taken in a load cycle.
  assign tails_load = occ.reload || (cfg.scan_active && !active_seen);

  if (TAIL_CHUNKS == 1) begin : g_shared_rotator
    // The loading tails pass through the slice rotator, which is idle in a
    // load cycle, and are held at their payload bit positions, which are the
    // unload bits of every slice word. The tails are reversed on the way in
    // and out, which turns the rotation toward bit 0 into one toward the
    // top, so the amount never changes. The word bits that share the rotator
    // with them land outside the mask. COMPARE reads core_scan_out itself.
    logic                 held_clk;
    logic [BUS_WIDTH-1:0] held;

    // Outside a load the word passes only while it is taken, which is the
    // only time the rotated word is used.
    always_comb begin
      rotate_in = link.word;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        rotate_in[BUS_WIDTH-1-c] = (tails_load && core_scan_out[c])
            || (word_take && link.word[BUS_WIDTH-1-c]);
      end
    end

    mlb_clock_gate u_tails_gate (
      .clk_i   (clk),
      .enable_i(tails_load),
      .clk_o   (held_clk)
    );

    always_ff @(posedge held_clk) begin
      held <= reverse(word_rotated);
    end

    assign unload_bits = held;
  end else begin : g_chunk_rotator
    // Bits for the next payload word are registered one cycle ahead. The
    // chunk index wraps, since a chunk out of range is never under the mask.
    logic                         tails_clk;
    logic [     NUM_CHANNELS-1:0] tails_held;
    logic [   TAIL_SLOT_BITS-1:0] tails_slots;
    logic [CHUNK_INDEX_WIDTH-1:0] chunk;
    logic [CHUNK_INDEX_WIDTH-1:0] chunk_current;
    logic [CHUNK_INDEX_WIDTH-1:0] chunk_previous;
    logic [        BUS_WIDTH-1:0] tails_joined;
    logic [        BUS_WIDTH-1:0] bits_next;

    assign rotate_in   = link.word;
    assign tails_slots = TAIL_SLOT_BITS'(tails_held);

    // chunk of the next payload word
    always_comb begin
      chunk_current = chunk;
      if (link.start) begin
        chunk_current = CHUNK_INDEX_WIDTH'('0 - word_offset);
      end else if (link.word_valid) begin
        chunk_current = chunk + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        chunk <= '0;
      end else begin
        chunk <= chunk_current;
      end
    end

    assign chunk_previous = chunk_current - 1'b1;
    assign tails_joined   = (wrap & tails_slots[chunk_previous*BUS_WIDTH+:BUS_WIDTH])
        | (stay & tails_slots[chunk_current*BUS_WIDTH+:BUS_WIDTH]);
    assign bits_next = rotate_down(tails_joined, '0 - bit_offset);

    mlb_clock_gate u_tails_gate (
      .clk_i   (clk),
      .enable_i(tails_load),
      .clk_o   (tails_clk)
    );

    always_ff @(posedge tails_clk) begin
      tails_held <= core_scan_out;
    end

    always_ff @(posedge clk) begin
      unload_bits <= bits_next;
    end
  end

  assign word_rotated = rotate_by_digits(rotate_in, offset_select);

  // Mask of the word at the link input. Bit b of slice word k is an unload
  // bit when it lies in the N payload bits from the offset.
  assign unload_take  = word_take && (cfg.mode == MODE_UNLOAD);

  for (genvar b = 0; b < BUS_WIDTH; b++) begin : g_mask
    logic [UNLOAD_WORDS-1:0] under;

    for (genvar k = 0; k < UNLOAD_WORDS; k++) begin : g_word
      localparam int POSITION = k * BUS_WIDTH + b;

      logic from_offset;
      logic before_end;

      assign from_offset = at_least(bit_offset_inverse, BUS_WIDTH - 1 - POSITION);
      assign before_end  = at_least(bit_offset, POSITION - NUM_CHANNELS + 1);
      assign under[k]    = slice_word[k] && from_offset && before_end;
    end

    assign unload_mask[b] = unload_take && (under != '0);
  end

  assign link.unload_bits = unload_bits;
  assign link.unload_mask = unload_mask;

  // ==========================================================================
  // Counters and first-fail record
  // ==========================================================================
  // The slice's results count one edge after its last word, at edge L + 1.
  // The fail register holds its value until the next SCAN header clears it,
  // at edge L + 1 at the earliest.
  // The pulse sequence of a shift starts the cycle after done, so the first
  // busy cycle is the count cycle.
  assign failing          = (cfg.mode == MODE_COMPARE) && (fail_slice != '0);
  assign counted          = occ.busy && !busy_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_flagged <= 1'b0;
    end else begin
      overrun_flagged <= overrun_now;
    end
  end

  // saturating counters, each behind a clock gate that a clear also opens
  assign counters_zero = !rst_n || cfg.clear;

  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int unsigned i = 0; i < SCAN_PACKET_WIDTH; i++) begin
      packets_carry[i] = carry;
      carry            = carry && packets[i];
    end
  end

  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int unsigned i = 0; i < SCAN_FAIL_COUNT_WIDTH; i++) begin
      fails_carry[i] = carry;
      carry          = carry && fail_count[i];
    end
  end

  mlb_clock_gate u_packets_gate (
    .clk_i   (clk),
    .enable_i(counters_zero || (counted && !(&packets))),
    .clk_o   (packets_clk)
  );

  mlb_clock_gate u_fails_gate (
    .clk_i   (clk),
    .enable_i(counters_zero || (counted && failing && !(&fail_count))),
    .clk_o   (fails_clk)
  );

  always_ff @(posedge packets_clk) begin
    packets <= {SCAN_PACKET_WIDTH{!counters_zero}} & (packets ^ packets_carry);
  end

  always_ff @(posedge fails_clk) begin
    fail_count <= {SCAN_FAIL_COUNT_WIDTH{!counters_zero}} & (fail_count ^ fails_carry);
  end

  // first fail since the clear
  always_ff @(posedge clk) begin
    if (counters_zero) begin
      recorded <= 1'b0;
    end else if (counted && failing) begin
      recorded <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (counters_zero) begin
      overrun_seen <= 1'b0;
    end else if (overrun_flagged) begin
      overrun_seen <= 1'b1;
    end
  end

  // The record clears one edge after the counters, when SCAN_PACKETS is
  // zero and no slice is counted. No READ samples it earlier.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_clear <= 1'b1;
    end else begin
      record_clear <= cfg.clear;
    end
  end

  assign record_load = counted && failing && !recorded;

  mlb_clock_gate u_record_gate (
    .clk_i   (clk),
    .enable_i(record_clear || record_load),
    .clk_o   (record_clk)
  );

  always_ff @(posedge record_clk) begin
    first_fail    <= packets;
    fail_channels <= {NUM_CHANNELS{counted}} & fail_slice;
  end

  assign cfg.fail_event    = (counted && failing) || overrun_flagged;
  assign cfg.overrun_event = overrun_flagged;
  assign cfg.packets       = packets;
  assign cfg.fail_count    = fail_count;
  assign cfg.first_fail    = first_fail;
  assign cfg.fail_channels = fail_channels;

endmodule
