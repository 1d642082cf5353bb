// ============================================================================
// mlb_sn_bridge.sv : dual-clock input FIFO with reset handshake
// ============================================================================

module mlb_sn_bridge #(
  parameter int unsigned BUS_WIDTH = 16
) (
  input logic                                sn_in_clk,
  input logic                                sn_in_rst_n,
  input logic                                sn_in_valid,
  input logic                                sn_in_sop,
  input logic                [BUS_WIDTH-1:0] sn_in_data,
  input logic                                clk,
  input logic                                rst_n,
        mlb_sn_bus_if.source                 bus
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned INDEX_WIDTH = $clog2(DEPTH);
  localparam int unsigned POINTER_WIDTH = INDEX_WIDTH + 1;
  localparam int unsigned ENTRY_WIDTH = BUS_WIDTH + 2;

  typedef logic [POINTER_WIDTH-1:0] pointer_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  // Each handshake output is a flop bit of its state, so that it crosses
  // without glitches.
  typedef enum logic [1:0] {
    WRITE_RUN     = 2'b00,
    WRITE_REQUEST = 2'b01,
    WRITE_ACK     = 2'b10
  } write_state_e;

  typedef enum logic [1:0] {
    READ_RUN   = 2'b00,
    READ_HOLD  = 2'b01,
    READ_DRAIN = 2'b10
  } read_state_e;

  localparam int unsigned WRITE_REQUEST_BIT = 0;
  localparam int unsigned WRITE_ACK_BIT = 1;
  localparam int unsigned READ_HOLD_BIT = 0;
  localparam int unsigned HANDSHAKE_WIDTH = 3;

  // ==========================================================================
  // Gray pointers
  // ==========================================================================
  function automatic pointer_t gray_to_binary(pointer_t gray);
    pointer_t binary;
    binary[POINTER_WIDTH-1] = gray[POINTER_WIDTH-1];
    for (int bit_index = POINTER_WIDTH - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  function automatic pointer_t gray_increment(pointer_t gray);
    pointer_t binary;
    binary = gray_to_binary(gray) + 1'b1;
    return binary ^ (binary >> 1);
  endfunction

  function automatic index_t gray_index(pointer_t gray);
    return index_t'(gray_to_binary(gray));
  endfunction

  logic         [ENTRY_WIDTH-1:0] memory             [DEPTH];

  // write side, sn_in_clk
  logic                           write_rst_n;
  logic                           reset_sample;
  write_state_e                   write_state;
  logic                           write_running;
  logic                           hold_seen;
  logic                           sequence_seen;
  logic                           ack_sequence;
  logic                           write_drop;
  logic                           write_mark;
  pointer_t                       write_pointer;
  pointer_t                       read_pointer_seen;
  logic                           full;
  logic                           write_live;
  logic                           write_word;
  logic                           write_enable;
  logic                           overflow;
  logic                           write_clear;

  // read side, clk
  read_state_e                    read_state;
  logic                           read_running;
  logic                           read_hold;
  logic                           read_sequence;
  logic                           request_seen;
  logic                           ack_level_seen;
  logic                           ack_sequence_seen;
  logic                           ack_seen;
  pointer_t                       read_pointer;
  pointer_t                       write_pointer_seen;
  logic                           empty;
  logic                           read_enable;
  logic                           read_clear;
  logic                           out_valid;
  logic         [ENTRY_WIDTH-1:0] out_entry;

  // ==========================================================================
  // Write side
  // ==========================================================================
  mlb_reset_sync u_write_reset_sync (
    .clk    (sn_in_clk),
    .rst_n_i(sn_in_rst_n),
    .rst_n_o(write_rst_n)
  );

  // The synchronized reset stops writes two edges after the first low
  // sample, so a packet starting at the edge between would lose all but its
  // first word. This flop stops writes one edge earlier and sets the drop
  // flag. It has no second stage, so its output must resolve within the
  // write enable's slack.
  always_ff @(posedge sn_in_clk) begin
    reset_sample <= sn_in_rst_n;
  end

  // Each new hold toggles its sequence bit, and the acknowledge returns the
  // bit. After a reset of this side it can answer a hold that the read side
  // is already dropping, and the read side must not take that acknowledge as
  // the answer to its next hold.
  mlb_sync #(
    .WIDTH(2)
  ) u_hold_sync (
    .clk    (sn_in_clk),
    .rst_n  (write_rst_n),
    .async_i({read_sequence, read_hold}),
    .sync_o ({sequence_seen, hold_seen})
  );

  // held at zero while this side is stopped, because the read pointer clears
  // in that time
  mlb_sync #(
    .WIDTH(POINTER_WIDTH)
  ) u_read_pointer_sync (
    .clk    (sn_in_clk),
    .rst_n  (write_running),
    .async_i(read_pointer),
    .sync_o (read_pointer_seen)
  );

  assign write_running = (write_state == WRITE_RUN);
  assign full          = (write_pointer == {~read_pointer_seen[POINTER_WIDTH-1-:2],
                                            read_pointer_seen[POINTER_WIDTH-3:0]});

  // A word that meets a full FIFO drops the rest of its packet, and so does
  // every word after a reset until the next start of packet.
  assign write_live = write_rst_n && reset_sample && write_running && !hold_seen;
  assign write_word = write_live && sn_in_valid && (sn_in_sop || !write_drop);
  assign write_enable = write_word && !full;
  assign overflow = write_word && full;

  always_ff @(posedge sn_in_clk) begin
    if (!write_rst_n) begin
      write_state  <= WRITE_REQUEST;
      write_drop   <= 1'b1;
      write_mark   <= 1'b0;
      ack_sequence <= 1'b0;
    end else begin
      if (hold_seen) begin
        ack_sequence <= sequence_seen;
      end

      unique case (write_state)
        WRITE_RUN: begin
          if (hold_seen) begin
            write_state <= WRITE_ACK;
            write_drop  <= 1'b1;
            write_mark  <= 1'b0;
          end else if (!reset_sample) begin
            write_drop <= 1'b1;
          end else if (overflow) begin
            write_drop <= 1'b1;
            write_mark <= 1'b1;
          end else if (write_enable && sn_in_sop) begin
            write_drop <= 1'b0;
            write_mark <= 1'b0;
          end
        end

        WRITE_REQUEST: begin
          if (hold_seen) begin
            write_state <= WRITE_ACK;
          end
        end

        WRITE_ACK: begin
          if (!hold_seen) begin
            write_state <= WRITE_RUN;
          end
        end

        default: begin
          write_state <= WRITE_REQUEST;
        end
      endcase
    end
  end

  // The pointer is cleared by the handshake and not by the local reset: it
  // clears only while the read side is held, so that no live synchronizer
  // sees it jump.
  assign write_clear = write_rst_n && hold_seen;

  always_ff @(posedge sn_in_clk) begin
    if (write_clear) begin
      write_pointer <= '0;
    end else if (write_enable) begin
      write_pointer <= gray_increment(write_pointer);
    end
  end

  // the marker can only be pending while the packet is dropped, so it lands
  // on a start of packet
  always_ff @(posedge sn_in_clk) begin
    if (write_enable) begin
      memory[gray_index(write_pointer)] <= {sn_in_sop, write_mark, sn_in_data};
    end
  end

  // ==========================================================================
  // Read side
  // ==========================================================================
  // independent levels, each with its own pair of flops
  mlb_sync #(
    .WIDTH(HANDSHAKE_WIDTH)
  ) u_handshake_sync (
    .clk    (clk),
    .rst_n  (rst_n),
    .async_i({ack_sequence, write_state[WRITE_ACK_BIT], write_state[WRITE_REQUEST_BIT]}),
    .sync_o ({ack_sequence_seen, ack_level_seen, request_seen})
  );

  mlb_sync #(
    .WIDTH(POINTER_WIDTH)
  ) u_write_pointer_sync (
    .clk    (clk),
    .rst_n  (read_running),
    .async_i(write_pointer),
    .sync_o (write_pointer_seen)
  );

  assign read_running = (read_state == READ_RUN);
  assign read_hold    = read_state[READ_HOLD_BIT];
  assign empty        = (read_pointer == write_pointer_seen);
  assign read_enable  = rst_n && read_running && !empty;
  assign ack_seen     = ack_level_seen && (ack_sequence_seen == read_sequence);

  assign read_clear   = rst_n && (read_state == READ_HOLD) && ack_seen && !request_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state    <= READ_HOLD;
      read_sequence <= 1'b0;
    end else begin
      unique case (read_state)
        READ_RUN: begin
          if (request_seen) begin
            read_state    <= READ_HOLD;
            read_sequence <= !read_sequence;
          end
        end

        READ_HOLD: begin
          if (read_clear) begin
            read_state <= READ_DRAIN;
          end
        end

        READ_DRAIN: begin
          if (!ack_seen && request_seen) begin
            read_state    <= READ_HOLD;
            read_sequence <= !read_sequence;
          end else if (!ack_seen) begin
            read_state <= READ_RUN;
          end
        end

        default: begin
          read_state <= READ_HOLD;
        end
      endcase
    end
  end

  // cleared by the handshake, as the write pointer
  always_ff @(posedge clk) begin
    if (read_clear) begin
      read_pointer <= '0;
    end else if (read_enable) begin
      read_pointer <= gray_increment(read_pointer);
    end
  end

  // ==========================================================================
  // Output word
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      out_entry <= memory[gray_index(read_pointer)];
    end
  end

  assign bus.valid = out_valid;
  assign bus.sop   = out_entry[ENTRY_WIDTH-1];
  assign bus.mark  = out_entry[ENTRY_WIDTH-2];
  assign bus.data  = out_entry[BUS_WIDTH-1:0];

endmodule
