// ============================================================================
// mlb_sn_bridge_chk.sv : bridge pointer, FIFO and reset handshake assertions
// ============================================================================

module mlb_sn_bridge_chk #(
  parameter int unsigned POINTER_WIDTH = 4,
  parameter int unsigned BUS_WIDTH     = 16
) (
  // write side
  input logic                     sn_in_clk,
  input logic                     sn_in_rst_n,
  input logic                     sn_in_valid,
  input logic [    BUS_WIDTH-1:0] sn_in_data,
  input logic                     write_rst_n,
  input logic                     reset_sample,
  input logic [              1:0] write_state,
  input logic                     hold_seen,
  input logic                     write_drop,
  input logic                     write_mark,
  input logic                     write_live,
  input logic                     write_enable,
  input logic                     write_clear,
  input logic                     sn_in_sop,
  input logic [POINTER_WIDTH-1:0] write_pointer,
  input logic [POINTER_WIDTH-1:0] read_pointer_seen,

  // read side
  input logic                     clk,
  input logic                     rst_n,
  input logic [              1:0] read_state,
  input logic                     request_seen,
  input logic                     ack_seen,
  input logic                     read_enable,
  input logic                     read_clear,
  input logic [POINTER_WIDTH-1:0] read_pointer,
  input logic [POINTER_WIDTH-1:0] write_pointer_seen,
  input logic                     bus_valid,
  input logic                     bus_sop,
  input logic                     bus_mark,
  input logic [    BUS_WIDTH-1:0] bus_data
);

  localparam logic [POINTER_WIDTH-1:0] DEPTH = POINTER_WIDTH'(2 ** (POINTER_WIDTH - 1));

  localparam logic [1:0] WRITE_RUN = 2'b00;
  localparam logic [1:0] WRITE_REQUEST = 2'b01;
  localparam logic [1:0] WRITE_ACK = 2'b10;

  localparam logic [1:0] READ_RUN = 2'b00;
  localparam logic [1:0] READ_HOLD = 2'b01;
  localparam logic [1:0] READ_DRAIN = 2'b10;

  // ==========================================================================
  // Arming
  // ==========================================================================
  // Each clock domain arms after two edges in a row with its own reset low,
  // from declared zeros. In simulation both resets and every flop start from
  // random values, and a spurious first edge can reach some flops only.
  logic write_reset_held = 1'b0;
  logic write_armed = 1'b0;
  logic reset_held = 1'b0;
  logic armed = 1'b0;
  logic write_checking;
  logic read_checking;

  always_ff @(posedge sn_in_clk) begin
    write_reset_held <= !write_rst_n;
    if (!write_rst_n && write_reset_held) begin
      write_armed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held) begin
      armed <= 1'b1;
    end
  end

  assign write_checking = sn_in_rst_n && write_rst_n && write_armed;
  assign read_checking  = rst_n && armed;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // binary value of a Gray pointer, as the parity of its upper bits
  function automatic logic [POINTER_WIDTH-1:0] binary_of(logic [POINTER_WIDTH-1:0] gray);
    logic [POINTER_WIDTH-1:0] binary;
    for (int bit_index = 0; bit_index < POINTER_WIDTH; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    return binary;
  endfunction

  function automatic logic [POINTER_WIDTH-1:0] next_gray(logic [POINTER_WIDTH-1:0] gray);
    logic [POINTER_WIDTH-1:0] binary;
    binary = binary_of(gray) + 1'b1;
    return binary ^ (binary >> 1);
  endfunction

  // words from one pointer back to another, modulo twice the depth
  function automatic logic [POINTER_WIDTH-1:0] words(logic [POINTER_WIDTH-1:0] ahead,
                                                     logic [POINTER_WIDTH-1:0] behind);
    return binary_of(ahead) - binary_of(behind);
  endfunction

  logic write_running;
  logic read_running;
  logic both_running;

  assign write_running = (write_state == WRITE_RUN);
  assign read_running  = (read_state == READ_RUN);
  assign both_running  = write_running && read_running;

  // last cycle of each side
  logic [POINTER_WIDTH-1:0] write_pointer_last;
  logic [POINTER_WIDTH-1:0] read_pointer_seen_last;
  logic                     write_enable_last;
  logic                     hold_seen_last;
  logic                     write_running_last;
  logic [POINTER_WIDTH-1:0] read_pointer_last;
  logic [POINTER_WIDTH-1:0] write_pointer_seen_last;
  logic                     read_enable_last;
  logic [              1:0] read_state_last;

  always_ff @(posedge sn_in_clk) begin
    write_pointer_last     <= write_pointer;
    read_pointer_seen_last <= read_pointer_seen;
    write_enable_last      <= write_enable;
    hold_seen_last         <= hold_seen;
    write_running_last     <= write_running;
  end

  always_ff @(posedge clk) begin
    read_pointer_last       <= read_pointer;
    write_pointer_seen_last <= write_pointer_seen;
    read_enable_last        <= read_enable;
    read_state_last         <= read_state;
  end

  logic                     write_moved;
  logic                     write_cleared;
  logic                     read_cleared;
  logic [POINTER_WIDTH-1:0] write_next;
  logic [POINTER_WIDTH-1:0] read_next;
  logic [POINTER_WIDTH-1:0] fill;
  logic [POINTER_WIDTH-1:0] write_fill_seen;
  logic [POINTER_WIDTH-1:0] read_fill_seen;
  logic [POINTER_WIDTH-1:0] read_view_step;
  logic [POINTER_WIDTH-1:0] write_view_step;
  logic                     write_one_flip;
  logic                     read_one_flip;

  assign write_moved     = (write_pointer != write_pointer_last);
  assign write_cleared   = write_moved && (write_pointer == '0) && !write_enable_last;
  assign read_cleared    = (read_state_last == READ_HOLD) && (read_state == READ_DRAIN);
  assign write_next      = next_gray(write_pointer_last);
  assign read_next       = next_gray(read_pointer_last);
  assign write_one_flip  = ($countones(write_pointer ^ write_pointer_last) <= 1);
  assign read_one_flip   = ($countones(read_pointer ^ read_pointer_last) <= 1);

  // true fill from both pointers, and the fill each side believes
  assign fill            = words(write_pointer, read_pointer);
  assign write_fill_seen = words(write_pointer, read_pointer_seen);
  assign read_fill_seen  = words(write_pointer_seen, read_pointer);
  assign read_view_step  = words(read_pointer_seen, read_pointer_seen_last);
  assign write_view_step = words(write_pointer_seen, write_pointer_seen_last);

  // ==========================================================================
  // Word model
  // ==========================================================================
  // Words are numbered as they are written and kept in a shadow copy. A hold
  // seen by the write side, or its own reset, closes the open packet and
  // discards a pending marker. A read pointer clear empties the model.
  localparam int unsigned COUNT_WIDTH = POINTER_WIDTH + 1;
  localparam int unsigned ENTRY_WIDTH = BUS_WIDTH + 2;
  localparam int unsigned SHADOW_DEPTH = 2 ** COUNT_WIDTH;
  localparam int unsigned RESET_COUNT_WIDTH = 2;

  logic                         packet_open;
  logic                         mark_due;
  logic                         sn_in_rst_n_last;
  logic                         flushed;
  logic                         node_reset_pending;
  logic                         restart_pending;
  logic [RESET_COUNT_WIDTH-1:0] input_resets;
  logic [RESET_COUNT_WIDTH-1:0] input_resets_flushed;
  logic [      COUNT_WIDTH-1:0] written;
  logic [      COUNT_WIDTH-1:0] taken;
  logic [      COUNT_WIDTH-1:0] model_fill;
  logic [      ENTRY_WIDTH-1:0] shadow               [SHADOW_DEPTH];
  logic [      ENTRY_WIDTH-1:0] expected_entry;

  assign model_fill = written - taken;

  always_ff @(posedge sn_in_clk) begin
    sn_in_rst_n_last <= sn_in_rst_n;
    if (sn_in_rst_n_last && !sn_in_rst_n) begin
      input_resets <= input_resets + 1'b1;
    end

    if (!sn_in_rst_n || hold_seen) begin
      packet_open <= 1'b0;
      mark_due    <= 1'b0;
    end else begin
      if (sn_in_valid) begin
        packet_open <= write_enable && (sn_in_sop || packet_open);
      end
      if (sn_in_valid && write_live && !write_enable && (sn_in_sop || packet_open)) begin
        mark_due <= 1'b1;
      end else if (write_enable && sn_in_sop) begin
        mark_due <= 1'b0;
      end
    end

    if (write_enable) begin
      shadow[written] <= {sn_in_sop, write_mark, sn_in_data};
      written         <= written + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_reset_pending <= 1'b1;
      restart_pending    <= 1'b0;
      flushed            <= 1'b0;
    end
    // An input reset that meets the end of a handshake can show its request
    // only after the flush, and the handshake then runs again. The write side
    // may take words in between, which the second flush loses, so a flush of
    // a hold raised for a request may lose words.
    if (read_state != READ_HOLD && request_seen) begin
      restart_pending <= 1'b1;
    end

    if (read_clear) begin
      taken                <= written;
      flushed              <= 1'b1;
      node_reset_pending   <= 1'b0;
      restart_pending      <= 1'b0;
      input_resets_flushed <= input_resets;
    end else if (read_enable) begin
      expected_entry <= shadow[taken];
      taken          <= taken + 1'b1;
    end
  end

  // ==========================================================================
  // Write side
  // ==========================================================================
  default clocking @(posedge sn_in_clk);
  endclocking

  default disable iff (!write_checking);

  // pointer steps
  mlb_sn_bridge_write_gray_step :
  assert property (write_enable_last && !hold_seen_last |-> write_pointer == write_next);

  mlb_sn_bridge_write_pointer_still :
  assert property (!write_enable_last && !hold_seen_last |-> !write_moved);

  mlb_sn_bridge_write_one_bit :
  assert property (write_one_flip || write_pointer == '0);

  mlb_sn_bridge_write_clears_under_hold :
  assert property (write_cleared |-> hold_seen_last);

  // Both pointer clears are checked at their own edge, because one edge
  // later a side with the faster clock may have seen the hold fall and run.
  mlb_sn_bridge_write_clear_alone :
  assert property (write_clear && write_pointer != '0 |-> !read_running);

  mlb_sn_bridge_write_running_only :
  assert property (write_enable |-> write_running && !hold_seen);

  // a reset sample stops writes and drops the rest of the packet
  mlb_sn_bridge_write_stops_on_sample :
  assert property (write_enable |-> reset_sample);

  mlb_sn_bridge_drop_on_sample :
  assert property (!reset_sample && write_running && !hold_seen |=> write_drop);

  mlb_sn_bridge_write_ack_empty :
  assert property (write_state == WRITE_ACK |-> write_pointer == '0);

  // overflow marker
  mlb_sn_bridge_mark_on_sop :
  assert property (write_enable && write_mark |-> sn_in_sop);

  mlb_sn_bridge_mark_while_dropping :
  assert property (write_mark |-> write_drop);

  // FIFO fill, the view lags the read pointer so it never shows room that
  // is not there
  mlb_sn_bridge_write_view_lags :
  assert property (both_running |-> write_fill_seen >= fill);

  mlb_sn_bridge_no_overflow :
  assert property (both_running |-> fill <= DEPTH);

  // a view that moved back would mean a pointer cleared under a live
  // synchronizer
  mlb_sn_bridge_read_view_forward :
  assert property (write_running_last && write_running |-> read_view_step <= DEPTH);

  // reset handshake
  mlb_sn_bridge_request_held :
  assert property (write_state == WRITE_REQUEST && !hold_seen |=> write_state == WRITE_REQUEST);

  mlb_sn_bridge_ack_held :
  assert property (write_state == WRITE_ACK && hold_seen |=> write_state == WRITE_ACK);

  mlb_sn_bridge_write_state_legal :
  assert property (write_state inside {WRITE_RUN, WRITE_REQUEST, WRITE_ACK});

  // packets are written whole or as a prefix, marked after an overflow
  mlb_sn_bridge_whole_packet :
  assert property (write_enable && !sn_in_sop |-> packet_open);

  mlb_sn_bridge_mark_after_overflow :
  assert property (write_enable |-> write_mark == (sn_in_sop && mark_due));

  // ==========================================================================
  // Read side
  // ==========================================================================
  // pointer steps
  mlb_sn_bridge_read_gray_step :
  assert property (@(posedge clk) disable iff (!read_checking) read_enable_last |-> read_pointer == read_next);

  mlb_sn_bridge_read_pointer_still :
  assert property (@(posedge clk) disable iff (!read_checking)
    !read_enable_last && !read_cleared |-> read_pointer == read_pointer_last);

  mlb_sn_bridge_read_one_bit :
  assert property (@(posedge clk) disable iff (!read_checking) read_one_flip || read_pointer == '0);

  mlb_sn_bridge_read_clear_alone :
  assert property (@(posedge clk) disable iff (!read_checking)
    read_clear && read_pointer != '0 |-> !write_running);

  mlb_sn_bridge_read_running_only :
  assert property (@(posedge clk) disable iff (!armed) read_enable |-> rst_n && read_running);

  // FIFO fill
  mlb_sn_bridge_no_underflow :
  assert property (@(posedge clk) disable iff (!read_checking) read_enable |-> fill >= 1);

  mlb_sn_bridge_read_view_lags :
  assert property (@(posedge clk) disable iff (!read_checking) both_running |-> read_fill_seen <= fill);

  // words leave once and in order, and only a reset loses them
  mlb_sn_bridge_in_order :
  assert property (@(posedge clk) disable iff (!read_checking || !flushed)
    bus_valid |-> {bus_sop, bus_mark, bus_data} == expected_entry);

  mlb_sn_bridge_read_only_written :
  assert property (@(posedge clk) disable iff (!read_checking || !flushed)
    read_enable |-> taken != written);

  mlb_sn_bridge_lost_only_in_reset :
  assert property (@(posedge clk) disable iff (!read_checking || !flushed)
    read_clear |-> taken == written || node_reset_pending || restart_pending
                   || input_resets != input_resets_flushed);

  mlb_sn_bridge_no_read_after_node_reset :
  assert property (@(posedge clk) disable iff (!armed) read_enable |-> !node_reset_pending);

  // a written word is read by the third clk edge while the read side runs
  mlb_sn_bridge_read_within_three :
  assert property (@(posedge clk) disable iff (!read_checking)
    (read_running && model_fill != '0 && !read_enable) [* 2]
    |=> !(read_running && model_fill != '0) || read_enable);

  mlb_sn_bridge_write_view_forward :
  assert property (@(posedge clk) disable iff (!read_checking)
    read_state_last == READ_RUN && read_running |-> write_view_step <= DEPTH);

  // reset handshake
  mlb_sn_bridge_hold_until_ack :
  assert property (@(posedge clk) disable iff (!read_checking)
    read_state == READ_HOLD && !(ack_seen && !request_seen) |=> read_state == READ_HOLD);

  mlb_sn_bridge_drain_until_released :
  assert property (@(posedge clk) disable iff (!read_checking)
    read_state == READ_DRAIN && ack_seen |=> read_state == READ_DRAIN);

  mlb_sn_bridge_reset_holds :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> read_state == READ_HOLD);

  mlb_sn_bridge_read_state_legal :
  assert property (@(posedge clk) disable iff (!read_checking)
    read_state inside {READ_RUN, READ_HOLD, READ_DRAIN});

  // ==========================================================================
  // Output word
  // ==========================================================================
  mlb_sn_bridge_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !bus_valid);

  mlb_sn_bridge_mark_out_on_sop :
  assert property (@(posedge clk) disable iff (!armed) bus_valid && bus_mark |-> bus_sop);

endmodule

bind mlb_sn_bridge mlb_sn_bridge_chk #(
  .POINTER_WIDTH(POINTER_WIDTH),
  .BUS_WIDTH    (BUS_WIDTH)
) u_mlb_sn_bridge_chk (
  .sn_in_clk         (sn_in_clk),
  .sn_in_rst_n       (sn_in_rst_n),
  .sn_in_valid       (sn_in_valid),
  .sn_in_data        (sn_in_data),
  .write_rst_n       (write_rst_n),
  .reset_sample      (reset_sample),
  .write_state       (write_state),
  .hold_seen         (hold_seen),
  .write_drop        (write_drop),
  .write_mark        (write_mark),
  .write_live        (write_live),
  .write_enable      (write_enable),
  .write_clear       (write_clear),
  .sn_in_sop         (sn_in_sop),
  .write_pointer     (write_pointer),
  .read_pointer_seen (read_pointer_seen),
  .clk               (clk),
  .rst_n             (rst_n),
  .read_state        (read_state),
  .request_seen      (request_seen),
  .ack_seen          (ack_seen),
  .read_enable       (read_enable),
  .read_clear        (read_clear),
  .read_pointer      (read_pointer),
  .write_pointer_seen(write_pointer_seen),
  .bus_valid         (out_valid),
  .bus_sop           (bus.sop),
  .bus_mark          (bus.mark),
  .bus_data          (bus.data)
);
