// ============================================================================
// mlb_sn_link.sv : bus stage, packet framing and in-flight fields
// ============================================================================

module mlb_sn_link
  import mlb_sn_pkg::*;
#(
  parameter int unsigned BUS_WIDTH = 16
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic               [NODE_ID_WIDTH-1:0] node_id,
         mlb_sn_bus_if.sink                      bus,
         mlb_sn_ctl_if.link                      ctl,
         mlb_sn_scan_if.link                     scan,
  output logic                                   sn_out_valid,
  output logic                                   sn_out_sop,
  output logic               [    BUS_WIDTH-1:0] sn_out_data
);

  localparam int unsigned HEADER_WORDS = (BUS_WIDTH < HEADER_WIDTH) ? HEADER_WIDTH / BUS_WIDTH : 1;
  localparam int unsigned DATA_WORDS = REG_DATA_WIDTH / BUS_WIDTH;
  localparam int unsigned HOLD_WORDS = DATA_WORDS - 1;
  localparam int unsigned STATUS_BIT = $clog2(DATA_WORDS);

  // Field offsets in the word that completes the header. At BUS_WIDTH 8
  // that is the second word, which carries header bits 15:8.
  localparam int unsigned UPPER_SHIFT = (HEADER_WORDS - 1) * BUS_WIDTH;
  localparam int unsigned TYPE_LSB = HEADER_TYPE_LSB - UPPER_SHIFT;
  localparam int unsigned NODE_LSB = HEADER_NODE_LSB - UPPER_SHIFT;

  logic                          blocked;
  logic                          header_open;
  logic                          write_open;
  logic                          read_open;
  logic                          payload_open;
  logic [PACKET_WORDS_WIDTH-1:0] index;
  logic [PACKET_WORDS_WIDTH-1:0] index_next;
  logic [PACKET_WORDS_WIDTH-1:0] index_carry;
  logic [    REG_ADDR_WIDTH-1:0] addr;
  logic                          capture;
  logic                          read_request;
  logic                          read_refused;

  // ==========================================================================
  // Word classes
  // ==========================================================================
  logic                          start_word;
  logic                          next_word;
  logic                          header_last;
  logic                          status_slot;
  logic                          data_first;
  logic                          read_data_word;
  logic                          status_word;
  logic                          payload_word;
  logic                          payload_last;

  assign start_word   = bus.valid && bus.sop;
  assign next_word    = bus.valid && !bus.sop && !blocked;

  // the index reaches DATA_WORDS with the status word
  assign status_slot  = index[STATUS_BIT];
  assign data_first   = (index[STATUS_BIT:0] == '0);

  assign payload_word = next_word && payload_open;

  always_comb begin
    read_data_word = 1'b0;
    status_word    = 1'b0;
    if (status_slot) begin
      status_word = next_word && (write_open || read_open);
    end else begin
      read_data_word = next_word && read_open;
    end
  end

  if (HEADER_WORDS > 1) begin : g_header_two_words
    always_ff @(posedge clk) begin
      header_open <= start_word || (header_open && !next_word);
    end

    assign header_last = next_word && header_open;
  end else begin : g_header_one_word
    assign header_open = 1'b0;
    assign header_last = start_word;
  end

  // ripple increment, carried in by every word after a start of packet
  always_comb begin
    logic carry;
    carry = bus.valid && !bus.sop;
    for (int unsigned i = 0; i < PACKET_WORDS_WIDTH; i++) begin
      index_carry[i] = carry;
      carry          = carry && index[i];
    end
  end

  assign index_next   = index ^ index_carry;
  assign payload_last = (index_next == ctl.packet_words);

  // ==========================================================================
  // Header decode
  // ==========================================================================
  packet_type_e                     header_type;
  logic         [NODE_ID_WIDTH-1:0] header_node;
  logic                             addressed;
  logic                             take_write;
  logic                             take_read;

  assign header_type = packet_type_e'(bus.data[TYPE_LSB+:TYPE_WIDTH]);
  assign header_node = bus.data[NODE_LSB+:NODE_ID_WIDTH];
  assign addressed   = (header_node == node_id);
  assign take_write  = (header_type == PKT_WRITE) && (addressed || header_node == NODE_BROADCAST);
  assign take_read   = (header_type == PKT_READ) && addressed;

  // ==========================================================================
  // Framing
  // ==========================================================================
  // A start of packet restarts framing in every state, which drops a packet
  // that is still incomplete. The packet flags and the index have no reset,
  // because no word class uses them before the first start of packet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked      <= 1'b1;
      read_request <= 1'b0;
    end else begin
      if (start_word) begin
        blocked <= 1'b0;
      end
      read_request <= header_last && take_read;
    end
  end

  always_ff @(posedge clk) begin
    if (header_last) begin
      write_open   <= take_write;
      read_open    <= take_read;
      payload_open <= (header_type == PKT_SCAN);
    end else if (start_word) begin
      write_open   <= 1'b0;
      read_open    <= 1'b0;
      payload_open <= 1'b0;
    end else begin
      if (status_word) begin
        write_open <= 1'b0;
        read_open  <= 1'b0;
      end
      if (payload_word && payload_last) begin
        payload_open <= 1'b0;
      end
    end

    index <= (start_word || header_last) ? '0 : index_next;

    if (read_request) begin
      read_refused <= ctl.refused;
    end
  end

  // ==========================================================================
  // Header fields
  // ==========================================================================
  logic header_clk;

  mlb_clock_gate u_header_gate (
    .clk_i   (clk),
    .enable_i(start_word),
    .clk_o   (header_clk)
  );

  always_ff @(posedge header_clk) begin
    capture <= bus.data[HEADER_CAPTURE];
    addr    <= bus.data[HEADER_REG_LSB+:REG_ADDR_WIDTH];
  end

  // ==========================================================================
  // Data words
  // ==========================================================================
  // The output register holds the last data word of a WRITE and the first
  // word of a READ snapshot. The other words wait in a shift register, which
  // WRITE data words enter from the top and READ words leave from the bottom.
  // A WRITE data word passes unchanged, because the scan host drives the
  // unload mask only on payload words.
  logic [BUS_WIDTH-1:0] held_word;

  if (DATA_WORDS > 1) begin : g_hold
    logic                                 write_shift;
    logic                                 read_shift;
    logic                                 hold_clk;
    logic [HOLD_WORDS-1:0][BUS_WIDTH-1:0] hold;
    logic [HOLD_WORDS-1:0][BUS_WIDTH-1:0] hold_shift;

    // every WRITE data word but the last, every READ word after the first
    assign write_shift = next_word && write_open && !status_slot && !(&index[STATUS_BIT-1:0]);
    assign read_shift  = read_data_word && !data_first;

    mlb_clock_gate u_hold_gate (
      .clk_i   (clk),
      .enable_i(read_request || write_shift || read_shift),
      .clk_o   (hold_clk)
    );

    if (HOLD_WORDS > 1) begin : g_shift
      assign hold_shift = {bus.data, hold[HOLD_WORDS-1:1]};
    end else begin : g_load
      assign hold_shift = bus.data;
    end

    always_ff @(posedge hold_clk) begin
      hold <= read_request ? ctl.rdata[REG_DATA_WIDTH-1:BUS_WIDTH] : hold_shift;
    end

    assign held_word = hold[0];
    assign ctl.wdata = {sn_out_data, hold};
  end else begin : g_no_hold
    // a single READ word waits in the output register
    assign held_word = '0;
    assign ctl.wdata = sn_out_data;
  end

  assign ctl.rd_req      = read_request;
  assign ctl.wr_req      = status_word && write_open;
  assign ctl.addr        = addr;
  assign ctl.overflow    = start_word && bus.mark;

  // ==========================================================================
  // Scan payload
  // ==========================================================================
  assign scan.start      = header_last && (header_type == PKT_SCAN);
  assign scan.capture    = (HEADER_WORDS == 1 && bus.sop) ? bus.data[HEADER_CAPTURE] : capture;
  assign scan.word_valid = payload_word;
  assign scan.last       = payload_word && payload_last;
  assign scan.word_index = index;
  assign scan.word       = bus.data;

  // ==========================================================================
  // Output stage
  // ==========================================================================
  // The output word loads on every input word and in the cycle of a READ
  // request, so it holds the first READ word until that word leaves. READ
  // words clear only the bus word, because the unload mask is zero outside
  // payload words.
  logic [BUS_WIDTH-1:0] out_word;
  logic                 refused_bit;
  logic                 out_clk;
  logic                 read_select;
  logic [BUS_WIDTH-1:0] pass_mask;

  assign refused_bit = read_open ? read_refused : ctl.refused;

  assign read_select = read_open && !status_slot && !start_word;
  assign pass_mask   = ~(scan.unload_mask |{BUS_WIDTH{read_select}});

  always_comb begin
    out_word = (bus.data & pass_mask) | (scan.unload_bits & scan.unload_mask)
             | (ctl.rdata[BUS_WIDTH-1:0] & {BUS_WIDTH{read_select && read_request}})
             | (held_word & {BUS_WIDTH{read_select && !read_request}});
    if (status_word) begin
      out_word[STATUS_TAKEN]   = 1'b1;
      out_word[STATUS_REFUSED] = bus.data[STATUS_REFUSED] | refused_bit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sn_out_valid <= 1'b0;
      sn_out_sop   <= 1'b0;
    end else begin
      sn_out_valid <= bus.valid && (bus.sop || !blocked);
      sn_out_sop   <= bus.sop;
    end
  end

  mlb_clock_gate u_out_gate (
    .clk_i   (clk),
    .enable_i(read_request || (bus.valid && !(read_data_word && data_first))),
    .clk_o   (out_clk)
  );

  always_ff @(posedge out_clk) begin
    sn_out_data <= out_word;
  end

endmodule
