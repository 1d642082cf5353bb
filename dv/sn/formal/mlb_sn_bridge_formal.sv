// ============================================================================
// mlb_sn_bridge_formal.sv : input bridge crossing and reset proof harness
// ============================================================================

module mlb_sn_bridge_formal #(
  parameter int unsigned BUS_WIDTH  = 8,
  parameter int unsigned RESET_MODE = 1,
  parameter bit          FILL_ONLY  = 1'b0
) (
  input logic                 sn_in_clk,
  input logic                 sn_in_rst_n,
  input logic                 sn_in_valid,
  input logic                 sn_in_sop,
  input logic [BUS_WIDTH-1:0] sn_in_data,
  input logic                 clk,
  input logic                 rst_n,
  input logic                 pick
);

  // resets after power-up: none, one side at a time, or overlapping
  localparam int unsigned RESETS_POWER_UP = 0;
  localparam int unsigned RESETS_ALONE = 1;
  localparam int unsigned RESETS_OVERLAP = 2;

  localparam int unsigned DEPTH = 8;
  localparam int unsigned INDEX_WIDTH = $clog2(DEPTH);
  localparam int unsigned POINTER_WIDTH = INDEX_WIDTH + 1;
  localparam int unsigned ENTRY_WIDTH = BUS_WIDTH + 2;
  localparam int unsigned COUNT_WIDTH = POINTER_WIDTH + 1;
  localparam int unsigned EPOCH_WIDTH = 2;
  localparam int unsigned AGE_WIDTH = 2;
  localparam int unsigned POWER_WIDTH = 2;
  localparam int unsigned STEP_WIDTH = 32;

  // handshake states
  localparam logic [1:0] WRITE_RUN = 2'd0;
  localparam logic [1:0] WRITE_REQUEST = 2'd1;
  localparam logic [1:0] WRITE_ACK = 2'd2;
  localparam logic [1:0] READ_RUN = 2'd0;
  localparam logic [1:0] READ_HOLD = 2'd1;
  localparam logic [1:0] READ_DRAIN = 2'd2;

  localparam logic [COUNT_WIDTH-1:0] FULL = COUNT_WIDTH'(DEPTH);
  localparam logic [EPOCH_WIDTH-1:0] RESETS_AHEAD = EPOCH_WIDTH'(2);
  localparam logic [AGE_WIDTH-1:0] READ_AGE = AGE_WIDTH'(2);
  localparam logic [AGE_WIDTH-1:0] AGE_SATURATED = '1;
  localparam logic [POWER_WIDTH-1:0] POWER_EDGES = POWER_WIDTH'(3);
  localparam logic [POWER_WIDTH-1:0] SYNC_EDGES = POWER_WIDTH'(2);

  typedef logic [POINTER_WIDTH-1:0] pointer_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_sn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) bus_if ();

  mlb_sn_bridge #(
    .BUS_WIDTH(BUS_WIDTH)
  ) u_bridge (
    .sn_in_clk  (sn_in_clk),
    .sn_in_rst_n(sn_in_rst_n),
    .sn_in_valid(sn_in_valid),
    .sn_in_sop  (sn_in_sop),
    .sn_in_data (sn_in_data),
    .clk        (clk),
    .rst_n      (rst_n),
    .bus        (bus_if.source)
  );

  logic                       write_enable;
  logic                       write_live;
  logic                       write_mark;
  logic                       read_enable;
  logic                       read_clear;
  logic                       write_running;
  logic                       read_running;
  pointer_t                   write_pointer;
  pointer_t                   read_pointer;
  logic     [ENTRY_WIDTH-1:0] out_entry;

  assign write_enable  = u_bridge.write_enable;
  assign write_live    = u_bridge.write_live;
  assign write_mark    = u_bridge.write_mark;
  assign read_enable   = u_bridge.read_enable;
  assign read_clear    = u_bridge.read_clear;
  assign write_running = u_bridge.write_running;
  assign read_running  = u_bridge.read_running;
  assign write_pointer = u_bridge.write_pointer;
  assign read_pointer  = u_bridge.read_pointer;
  assign out_entry     = {bus_if.sop, bus_if.mark, bus_if.data};

  function automatic pointer_t binary_of(pointer_t gray);
    pointer_t binary;
    for (int bit_index = 0; bit_index < int'(POINTER_WIDTH); bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    return binary;
  endfunction

  pointer_t in_flight;

  assign in_flight = binary_of(write_pointer) - binary_of(read_pointer);

  function automatic logic single_step(pointer_t current, pointer_t previous);
    pointer_t change;
    change = current ^ previous;
    return (change & (change - 1'b1)) == '0;
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Both resets are low at power-up until each clock has had three edges.
  // After that sn_in_rst_n may start at any time, and rst_n only while both
  // sides run with no input reset in flight, or while sn_in_rst_n is low.
  // RESETS_ALONE allows one reset at a time, and RESETS_POWER_UP none after
  // power-up.
  logic [POWER_WIDTH-1:0] write_power_edges = '0;
  logic [POWER_WIDTH-1:0] read_power_edges = '0;
  logic                   sn_in_rst_n_q = 1'b0;
  logic [            1:0] write_low_samples = '1;
  logic                   rst_n_q = 1'b0;
  logic                   both_running;
  logic                   handshake_idle;

  assign both_running   = write_running && read_running;
  assign handshake_idle = both_running && write_low_samples == '0;

  always_ff @(posedge sn_in_clk) begin
    sn_in_rst_n_q     <= sn_in_rst_n;
    write_low_samples <= {write_low_samples[0], !sn_in_rst_n};
    if (write_power_edges != POWER_EDGES) begin
      write_power_edges <= write_power_edges + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    if (read_power_edges != POWER_EDGES) begin
      read_power_edges <= read_power_edges + 1'b1;
    end
  end

  // Each reset is synchronous to its own clock, so it moves only in a step
  // where that clock rises.
  logic     [STEP_WIDTH-1:0] step_now;
  logic     [STEP_WIDTH-1:0] step_past;
  logic                      sn_in_clk_past;
  logic                      clk_past;
  logic                      sn_in_rst_n_past;
  logic                      rst_n_past;

  pointer_t                  write_pointer_past;
  pointer_t                  read_pointer_past;
  logic                      write_running_past;
  logic                      read_running_past;

  assign step_now = STEP_WIDTH'({
    write_pointer, read_pointer, write_running, read_running, sn_in_clk, clk, sn_in_rst_n, rst_n
  });
  assign {write_pointer_past, read_pointer_past, write_running_past, read_running_past,
          sn_in_clk_past, clk_past, sn_in_rst_n_past, rst_n_past} = step_past[2*POINTER_WIDTH+5:0];

  mlb_step_formal u_step (
    .value     (step_now),
    .value_past(step_past)
  );

  // A step in which neither clock moves changes nothing that is sampled, so
  // such steps are left out.
  always_comb begin
    assume (sn_in_clk != sn_in_clk_past || clk != clk_past);
    if (!(sn_in_clk && !sn_in_clk_past)) begin
      assume (sn_in_rst_n == sn_in_rst_n_past);
    end
    if (!(clk && !clk_past)) begin
      assume (rst_n == rst_n_past);
    end
    if (write_power_edges != POWER_EDGES || read_power_edges != POWER_EDGES) begin
      assume (!sn_in_rst_n);
      assume (!rst_n);
    end
    // a cover of the full FIFO needs no packets, only words
    if (FILL_ONLY) begin
      assume (sn_in_sop && sn_in_data == '0 && !pick);
    end
    if (RESET_MODE == RESETS_POWER_UP) begin
      assume (!(sn_in_rst_n_q && !sn_in_rst_n));
      assume (!(rst_n_q && !rst_n));
    end
    if (RESET_MODE == RESETS_ALONE) begin
      if (sn_in_rst_n_q && !sn_in_rst_n) begin
        assume (handshake_idle && rst_n);
      end
      if (rst_n_q && !rst_n) begin
        assume (handshake_idle && sn_in_rst_n && write_low_samples == '0);
      end
    end
    if (rst_n_q && !rst_n) begin
      assume (handshake_idle || !sn_in_rst_n);
    end
  end

  // ==========================================================================
  // Write side model
  // ==========================================================================
  // Words are numbered as they are written. A packet stays open while every
  // one of its valid words was written since its start of packet, and an
  // overflow is a live word of an open packet, or a start of packet, that
  // was not written.
  count_t                   written;
  logic   [EPOCH_WIDTH-1:0] write_resets = '0;
  logic   [EPOCH_WIDTH-1:0] write_resets_flushed = '0;
  logic   [EPOCH_WIDTH-1:0] flushes_seen = '0;
  logic   [EPOCH_WIDTH-1:0] flushes = '0;
  logic                     write_model_valid = 1'b0;
  logic                     packet_open = 1'b0;
  logic                     mark_due = 1'b0;
  logic                     overflow;
  logic                     expected_mark;
  logic                     tracked_written = 1'b0;
  count_t                   tracked_number;
  logic   [ENTRY_WIDTH-1:0] tracked_entry;
  logic                     partial_write = 1'b0;
  logic                     wrong_mark = 1'b0;

  assign overflow      = sn_in_valid && write_live && !write_enable && (sn_in_sop || packet_open);
  assign expected_mark = sn_in_sop && mark_due;

  always_ff @(posedge sn_in_clk) begin
    flushes_seen  <= flushes;
    partial_write <= write_model_valid && write_enable && !sn_in_sop && !packet_open;
    wrong_mark    <= write_model_valid && write_enable && (write_mark != expected_mark);

    if (write_enable) begin
      written <= written + 1'b1;
    end

    // power-up writes from unknown state are checked from the first flush
    if (flushes != flushes_seen) begin
      write_model_valid <= 1'b1;
    end

    // The count stops two ahead of the flushes, so that it never wraps onto
    // them. Two is enough for a reset that falls in the step of a flush.
    if (sn_in_rst_n_q && !sn_in_rst_n && write_resets - write_resets_flushed < RESETS_AHEAD) begin
      write_resets <= write_resets + 1'b1;
    end

    // either reset closes the packet and discards a pending marker
    if (!sn_in_rst_n || flushes != flushes_seen) begin
      packet_open <= 1'b0;
      mark_due    <= 1'b0;
    end else begin
      if (sn_in_valid) begin
        packet_open <= write_enable && (sn_in_sop || packet_open);
      end
      if (overflow) begin
        mark_due <= 1'b1;
      end else if (write_enable && sn_in_sop) begin
        mark_due <= 1'b0;
      end
    end

    // one word of the run is tracked, chosen by the solver
    if (write_enable && pick && !tracked_written) begin
      tracked_written <= 1'b1;
      tracked_number  <= written;
      tracked_entry   <= {sn_in_sop, expected_mark, sn_in_data};
    end
  end

  // ==========================================================================
  // Read side model
  // ==========================================================================
  // A flush empties the model at the read pointer clear. It may lose words
  // only with a reset pending from either side, the tracked word among them.
  // A write reset that meets the end of a handshake can show its request to
  // the read side only after the flush. The read side then runs the
  // handshake again, and the words written between the two flushes are lost.
  // A flush of a hold raised for a request may therefore lose words.
  count_t                 taken;
  count_t                 fill;
  logic                   model_valid = 1'b0;
  logic                   read_reset_pending = 1'b0;
  logic                   restart_pending = 1'b0;
  logic                   reset_pending;
  logic                   tracked_gone = 1'b0;
  logic                   tracked_live;
  logic                   tracked_ready;
  logic                   tracked_out = 1'b0;
  logic                   tracked_lost = 1'b0;
  logic   [AGE_WIDTH-1:0] tracked_age = '0;
  logic                   empty_read = 1'b0;
  logic                   stale_read = 1'b0;
  logic                   spurious_flush = 1'b0;
  logic                   stalled_read = 1'b0;

  assign fill = written - taken;
  assign reset_pending = read_reset_pending || restart_pending
                         || (write_resets != write_resets_flushed);
  assign tracked_live = tracked_written && !tracked_gone;
  assign tracked_ready = tracked_live && tracked_age >= READ_AGE && !reset_pending && rst_n;

  always_ff @(posedge clk) begin
    tracked_out    <= 1'b0;
    tracked_lost   <= 1'b0;
    empty_read     <= read_enable && (!model_valid || fill == '0);
    stale_read     <= read_enable && read_reset_pending;
    spurious_flush <= read_clear && !reset_pending && fill != '0;
    stalled_read   <= tracked_ready && !read_enable;

    // the age counts clk edges after the write at which the read side runs
    if (tracked_live && read_running && tracked_age != AGE_SATURATED) begin
      tracked_age <= tracked_age + 1'b1;
    end

    if (!rst_n) begin
      read_reset_pending <= 1'b1;
    end

    // a hold raised for a request may come from an input reset that began
    // before the last flush
    if (u_bridge.read_state != READ_HOLD && u_bridge.request_seen) begin
      restart_pending <= 1'b1;
    end

    if (read_clear) begin
      taken                <= written;
      model_valid          <= 1'b1;
      flushes              <= flushes + 1'b1;
      write_resets_flushed <= write_resets;
      read_reset_pending   <= 1'b0;
      restart_pending      <= 1'b0;
      if (tracked_live) begin
        tracked_gone <= 1'b1;
        tracked_lost <= 1'b1;
      end
    end else if (read_enable) begin
      taken <= taken + 1'b1;
      if (tracked_live && taken == tracked_number) begin
        tracked_gone <= 1'b1;
        tracked_out  <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    // words leave once, in order, and only from a filled FIFO
    tracked_in_order : assert (!tracked_out || (bus_if.valid && out_entry == tracked_entry));
    no_read_when_empty : assert (!empty_read);
    fill_within_depth : assert (!model_valid || fill <= FULL);

    // packets are written whole or as a prefix, marked after an overflow
    no_partial_packet : assert (!partial_write);
    mark_after_overflow : assert (!wrong_mark);

    // nothing from before a reset is replayed
    words_lost_only_on_reset : assert (!spurious_flush);
    no_read_after_node_reset : assert (!stale_read);

    // a written word leaves by the third clk edge after its write, or after
    // the read side runs again
    read_without_stall : assert (!stalled_read);

    if (model_valid) begin
      // Gray pointers move one bit at a time while the other side samples
      // them, and never differ by more than the depth
      write_gray_step :
      assert (single_step(write_pointer, write_pointer_past) || !read_running_past);
      read_gray_step : assert (single_step(read_pointer, read_pointer_past) || !write_running_past);
      pointers_within_depth : assert (!both_running || in_flight <= POINTER_WIDTH'(DEPTH));
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // With one reset at a time, these relations between the bridge, its
  // synchronizers and the model hold in every reachable state, which makes
  // the properties provable by induction.

  if (RESET_MODE != RESETS_OVERLAP) begin : g_lemmas
    logic           powered;
    logic     [1:0] write_state;
    logic     [1:0] read_state;
    logic           reset_meta;
    logic           hold_meta;
    logic           hold_seen;
    logic           sequence_meta;
    logic           sequence_seen;
    logic           read_sequence;
    logic           ack_sequence;
    logic           ack_sequence_meta;
    logic           ack_sequence_seen;
    logic           ack_meta;
    logic           request_meta;
    logic           ack_seen;
    logic           request_seen;
    pointer_t       write_meta;
    pointer_t       write_seen;
    pointer_t       read_meta;
    pointer_t       read_seen;
    pointer_t       meta_ahead;
    pointer_t       seen_ahead;
    pointer_t       read_meta_behind;
    pointer_t       read_seen_behind;
    count_t         distance;
    pointer_t       tracked_slot;

    assign powered = write_power_edges == POWER_EDGES && read_power_edges == POWER_EDGES;
    assign write_state = u_bridge.write_state;
    assign read_state = u_bridge.read_state;
    assign reset_meta = u_bridge.u_write_reset_sync.meta;
    assign {sequence_meta, hold_meta} = u_bridge.u_hold_sync.meta;
    assign hold_seen = u_bridge.hold_seen;
    assign sequence_seen = u_bridge.sequence_seen;
    assign {ack_sequence_meta, ack_meta, request_meta} = u_bridge.u_handshake_sync.meta;
    assign ack_seen = u_bridge.ack_level_seen;
    assign ack_sequence_seen = u_bridge.ack_sequence_seen;
    assign read_sequence = u_bridge.read_sequence;
    assign ack_sequence = u_bridge.ack_sequence;
    assign request_seen = u_bridge.request_seen;
    assign write_meta = u_bridge.u_write_pointer_sync.meta;
    assign write_seen = u_bridge.write_pointer_seen;
    assign read_meta = u_bridge.u_read_pointer_sync.meta;
    assign read_seen = u_bridge.read_pointer_seen;
    assign meta_ahead = binary_of(write_meta) - binary_of(read_pointer);
    assign seen_ahead = binary_of(write_seen) - binary_of(read_pointer);
    assign read_meta_behind = binary_of(write_pointer) - binary_of(read_meta);
    assign read_seen_behind = binary_of(write_pointer) - binary_of(read_seen);
    assign distance = tracked_number - taken;
    assign tracked_slot = binary_of(read_pointer) + POINTER_WIDTH'(distance);

    logic [1:0] handshake_meta;
    logic [1:0] handshake_seen;
    logic       write_reset_seen;
    logic       in_window;

    assign handshake_meta   = {ack_meta, request_meta};
    assign handshake_seen   = {ack_seen, request_seen};
    assign write_reset_seen = !reset_meta || !u_bridge.write_rst_n;
    assign in_window        = write_state == WRITE_ACK && read_state == READ_HOLD;

    always_comb begin
      lemma_age_after_write : assert (tracked_written || tracked_age == '0);
      lemma_out_after_write : assert (!tracked_out || (tracked_written && tracked_gone));

      // power-up
      if (write_power_edges != '0) begin
        lemma_reset_samples :
        assert (reset_meta == u_bridge.reset_sample && reset_meta == sn_in_rst_n_q
                && write_low_samples[0] == !reset_meta);
        lemma_closed_before_flush : assert (model_valid || (!packet_open && !mark_due));
      end
      if (write_power_edges >= SYNC_EDGES) begin
        lemma_reset_pipeline : assert (write_low_samples[1] == !u_bridge.write_rst_n);
      end
      if (!powered && write_power_edges != '0) begin
        lemma_reset_meta : assert (!reset_meta);
      end
      if (!powered && write_power_edges >= SYNC_EDGES) begin
        lemma_reset_out : assert (!u_bridge.write_rst_n);
      end
      if (write_power_edges == POWER_EDGES) begin
        lemma_write_state_legal : assert (write_state != 2'd3);
        lemma_write_reset_state : assert (model_valid || write_state != WRITE_RUN);
        lemma_write_stopped :
        assert (write_state == WRITE_RUN || (u_bridge.write_drop && !u_bridge.write_mark));
      end
      if (!powered && write_power_edges == POWER_EDGES) begin
        lemma_write_in_reset : assert (write_state == WRITE_REQUEST && !hold_meta && !hold_seen);
      end
      if (read_power_edges != '0) begin
        lemma_read_state_legal : assert (read_state != 2'd3);
        lemma_handshake_legal : assert (handshake_meta != 2'b11 && handshake_seen != 2'b11);
        lemma_pending_before_flush : assert (model_valid || read_reset_pending);
        lemma_read_before_flush :
        assert (model_valid || (read_state == READ_HOLD && !read_sequence && !bus_if.valid));
      end
      if (read_power_edges != '0 && !rst_n_q) begin
        lemma_node_reset_seen :
        assert (read_state == READ_HOLD && !read_sequence && read_reset_pending && handshake_meta == '0
                && handshake_seen == '0 && !bus_if.valid);
      end
      if (!powered && read_power_edges != '0) begin
        lemma_read_in_reset : assert (handshake_meta == '0 && handshake_seen == '0);
      end
      if (read_power_edges >= SYNC_EDGES && !model_valid) begin
        lemma_write_view_held : assert (write_meta == '0 && write_seen == '0);
      end
      if (!model_valid) begin
        lemma_no_flush : assert (flushes == '0 && flushes_seen == '0 && !write_model_valid);
      end

      // each hold and acknowledge carries the sequence of the hold now raised
      if (powered) begin
        lemma_hold_sequence :
        assert ((!hold_meta || sequence_meta == read_sequence)
                && (!hold_seen || sequence_seen == read_sequence));
        lemma_ack_sequence :
        assert ((write_state != WRITE_ACK || ack_sequence == read_sequence)
                && (!ack_meta || ack_sequence_meta == read_sequence)
                && (!ack_seen || ack_sequence_seen == read_sequence));
      end

      // handshake before the first flush
      if (powered && !model_valid) begin
        lemma_hold_chain : assert (!hold_seen || hold_meta);
        lemma_ack_chain :
        assert ((!ack_seen || ack_meta) && (!ack_meta || write_state == WRITE_ACK));
      end
      if (powered && u_bridge.write_rst_n && !reset_meta) begin
        lemma_reset_from_run :
        assert (write_state == WRITE_RUN && read_state == READ_RUN && model_valid);
      end
      if (powered && write_state == WRITE_ACK) begin
        lemma_ack_cleared : assert (write_pointer == '0);
        lemma_ack_out_of_reset : assert (u_bridge.write_rst_n && reset_meta && sn_in_rst_n);
      end
      if (powered && !model_valid && write_state == WRITE_ACK) begin
        lemma_ack_holds : assert (hold_meta && hold_seen);
      end

      // handshake phases after the first flush
      if (model_valid) begin
        lemma_powered : assert (powered);
        lemma_write_model_closed :
        assert (write_model_valid || (flushes == 2'd1 && flushes_seen == '0
                                      && !packet_open && !mark_due && write_state == WRITE_ACK
                                      && read_state == READ_DRAIN));
        lemma_flush_seen :
        assert (flushes_seen == flushes
                || (flushes_seen + 1'b1 == flushes && write_state == WRITE_ACK
                    && read_state == READ_DRAIN));
        lemma_pending_in_reset :
        assert (!(write_reset_seen || write_state == WRITE_REQUEST || read_state == READ_HOLD)
                || reset_pending);
        lemma_read_pending_held : assert (!read_reset_pending || read_state == READ_HOLD);
        lemma_restart_counted : assert (!restart_pending || write_resets != write_resets_flushed);
        lemma_one_reset :
        assert (!read_reset_pending || (write_resets == write_resets_flushed
                                        && write_state != WRITE_REQUEST && u_bridge.write_rst_n
                                        && reset_meta && write_low_samples == '0));
        lemma_input_reset_seen :
        assert (write_resets == write_resets_flushed || write_low_samples != '0
                || write_state == WRITE_REQUEST || read_state == READ_HOLD);
        lemma_drain_settled : assert (read_state != READ_DRAIN || !reset_pending);
        lemma_input_reset_alone :
        assert (write_resets == write_resets_flushed || (rst_n && rst_n_q));
        if (!u_bridge.write_rst_n) begin
          lemma_input_reset_early :
          assert (write_resets != write_resets_flushed && write_state != WRITE_ACK
                  && (write_state != WRITE_RUN || read_state == READ_RUN));
        end
        lemma_request_in_reset : assert (write_state != WRITE_REQUEST || read_state != READ_DRAIN);
      end
      if (model_valid && read_state == READ_RUN) begin
        lemma_run_hold_low : assert (!hold_meta && !hold_seen && !ack_meta && !ack_seen);
        lemma_run_request :
        assert (write_state != WRITE_ACK && (!request_seen || request_meta)
                && (write_state != WRITE_RUN || (!request_meta && !request_seen)));
      end
      if (model_valid && read_state == READ_HOLD && write_state == WRITE_RUN) begin
        lemma_node_reset_start :
        assert ((!hold_seen || hold_meta) && handshake_meta == '0 && handshake_seen == '0);
      end
      if (model_valid && read_state == READ_HOLD && write_state == WRITE_REQUEST) begin
        lemma_input_reset_start :
        assert ((!hold_seen || hold_meta) && handshake_meta == 2'b01 && handshake_seen == 2'b01);
      end
      if (model_valid && in_window) begin
        lemma_window_hold : assert (hold_meta && hold_seen);
        lemma_window_handshake :
        assert ((handshake_seen == handshake_meta || handshake_meta == 2'b10)
                && (handshake_seen != 2'b10 || handshake_meta == 2'b10)
                && handshake_meta != 2'b11 && handshake_seen != 2'b11);
      end
      if (model_valid && read_state == READ_DRAIN) begin
        lemma_drain_empty :
        assert (read_pointer == '0 && write_meta == '0 && write_seen == '0 && !bus_if.valid
                && !request_meta && !request_seen && write_state != WRITE_REQUEST);
      end
      if (model_valid && read_state == READ_DRAIN && write_state == WRITE_ACK) begin
        lemma_ack_drain : assert (ack_meta && ack_seen && (!hold_meta || hold_seen));
        lemma_ack_closed : assert (flushes_seen != flushes || (!packet_open && !mark_due));
      end
      if (model_valid && read_state == READ_DRAIN && write_state == WRITE_RUN) begin
        lemma_drain_released :
        assert (!hold_meta && !hold_seen && (!ack_meta || ack_seen) && read_meta == '0
                && read_seen == '0);
      end

      // FIFO contents after the first flush
      if (model_valid) begin
        lemma_fill_bound : assert (fill <= FULL);
      end
      if (model_valid && !in_window) begin
        lemma_fill : assert (fill == COUNT_WIDTH'(in_flight) && in_flight <= POINTER_WIDTH'(DEPTH));
      end
      if (model_valid && read_state == READ_RUN) begin
        lemma_write_view : assert (seen_ahead <= meta_ahead && meta_ahead <= in_flight);
      end
      if (model_valid && write_state == WRITE_RUN) begin
        lemma_read_view :
        assert (in_flight <= read_meta_behind && read_meta_behind <= read_seen_behind
                && read_seen_behind <= POINTER_WIDTH'(DEPTH));
      end
      if (write_model_valid && write_state == WRITE_RUN && !write_reset_seen) begin
        lemma_drop_flag : assert (packet_open == !u_bridge.write_drop);
        lemma_mark_flag : assert (mark_due == u_bridge.write_mark && !(mark_due && packet_open));
      end
      if (model_valid && tracked_live) begin
        lemma_tracked_inside : assert (distance < fill);
        lemma_tracked_stored :
        assert (u_bridge.memory[INDEX_WIDTH'(tracked_slot)] == tracked_entry);
        if (tracked_age != '0) begin
          lemma_tracked_held :
          assert (read_state == READ_RUN || (read_state == READ_HOLD && reset_pending));
        end
        if (tracked_age != '0 && read_state == READ_RUN) begin
          lemma_tracked_sampled : assert (distance < COUNT_WIDTH'(meta_ahead));
        end
        if (tracked_age >= READ_AGE && read_state == READ_RUN) begin
          lemma_tracked_seen : assert (distance < COUNT_WIDTH'(seen_ahead));
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (model_valid) begin
      cover_word_out : cover (tracked_out);
      cover_full : cover (fill == FULL && write_model_valid);
      cover_overflow : cover (overflow && write_model_valid);
      cover_old_word_after_input_reset :
      cover (read_enable && write_resets != write_resets_flushed);
      cover_word_lost : cover (tracked_lost && write_model_valid);
      cover_input_reset_handshake : cover (2'(u_bridge.write_state) == WRITE_REQUEST);
      cover_node_reset_flush : cover (read_clear && read_reset_pending);
    end
  end

endmodule
