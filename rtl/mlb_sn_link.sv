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
  localparam int unsigned DATA_INDEX_WIDTH = (DATA_WORDS > 1) ? $clog2(DATA_WORDS) : 1;
  localparam int unsigned STATUS_BIT = $clog2(DATA_WORDS);

  // Field offsets in the word that completes the header. At BUS_WIDTH 8
  // that is the second word, which carries header bits 15:8.
  localparam int unsigned UPPER_SHIFT = (HEADER_WORDS - 1) * BUS_WIDTH;
  localparam int unsigned TYPE_LSB = HEADER_TYPE_LSB - UPPER_SHIFT;
  localparam int unsigned NODE_LSB = HEADER_NODE_LSB - UPPER_SHIFT;
  localparam int unsigned READ_BIT = TYPE_LSB + 1;

  logic                                         blocked;
  logic                                         header_open;
  logic                                         request_open;
  logic                                         payload_open;
  logic                                         read_packet;
  logic [PACKET_WORDS_WIDTH-1:0]                index;
  logic [PACKET_WORDS_WIDTH-1:0]                index_next;
  logic [    REG_ADDR_WIDTH-1:0]                addr;
  logic                                         capture;
  logic                                         read_request;
  logic                                         read_refused;
  logic [        DATA_WORDS-1:0][BUS_WIDTH-1:0] data;
  logic                                         snapshot_load;
  logic [         BUS_WIDTH-1:0]                passed_word;
  logic [         BUS_WIDTH-1:0]                out_word;

  // ==========================================================================
  // Word classes
  // ==========================================================================
  logic                                         start_word;
  logic                                         next_word;
  logic                                         header_last;
  logic                                         status_slot;
  logic                                         write_data_word;
  logic                                         read_data_word;
  logic                                         status_word;
  logic                                         payload_word;
  logic                                         payload_last;
  logic [        DATA_WORDS-1:0]                word_here;

  assign start_word      = bus.valid && bus.sop;
  assign next_word       = bus.valid && !bus.sop && !blocked;

  // The index counts the words after the header, so it reaches DATA_WORDS
  // with the status word of a WRITE or READ.
  assign status_slot     = index[STATUS_BIT];
  assign write_data_word = next_word && request_open && !read_packet && !status_slot;
  assign read_data_word  = next_word && request_open && read_packet && !status_slot;
  assign status_word     = next_word && request_open && status_slot;
  assign payload_word    = next_word && payload_open;

  if (HEADER_WORDS > 1) begin : g_header_two_words
    assign header_last = next_word && header_open;
  end else begin : g_header_one_word
    assign header_open = 1'b0;
    assign header_last = start_word;
  end

  if (DATA_WORDS > 1) begin : g_data_index
    for (genvar k = 0; k < DATA_WORDS; k++) begin : g_word
      assign word_here[k] = (index[DATA_INDEX_WIDTH-1:0] == DATA_INDEX_WIDTH'(k));
    end
  end else begin : g_data_index_zero
    assign word_here = 1'b1;
  end

  // carry into each bit of a ripple increment
  function automatic logic [PACKET_WORDS_WIDTH-1:0] carries(logic [PACKET_WORDS_WIDTH-1:0] value);
    logic carry;
    carry = 1'b1;
    for (int unsigned i = 0; i < PACKET_WORDS_WIDTH; i++) begin
      carries[i] = carry;
      carry      = carry && value[i];
    end
  endfunction

  // the last payload word brings the index up to PACKET_WORDS
  assign index_next   = index ^ carries(index);
  assign payload_last = ((index ^ ctl.packet_words) == carries(index));

  // ==========================================================================
  // Header decode
  // ==========================================================================
  packet_type_e                     header_type;
  logic         [NODE_ID_WIDTH-1:0] header_node;
  logic                             addressed;
  logic                             take_write;
  logic                             take_read;
  logic                             take_scan;

  assign header_type = packet_type_e'(bus.data[TYPE_LSB+:TYPE_WIDTH]);
  assign header_node = bus.data[NODE_LSB+:NODE_ID_WIDTH];
  assign addressed   = (header_node == node_id);
  assign take_write  = (header_type == PKT_WRITE) && (addressed || header_node == NODE_BROADCAST);
  assign take_read   = (header_type == PKT_READ) && addressed;
  assign take_scan   = (header_type == PKT_SCAN);

  // ==========================================================================
  // Framing
  // ==========================================================================
  // Framing moves only with valid words. A start of packet restarts it in
  // every state, which drops a packet that is still incomplete. The packet
  // flags and the index are left unknown until the first start of packet,
  // because every word class waits for it.
  logic word_clk;

  mlb_clock_gate u_word_gate (
    .clk_i   (clk),
    .enable_i(bus.valid || !rst_n),
    .clk_o   (word_clk)
  );

  always_ff @(posedge word_clk) begin
    blocked <= !rst_n || (blocked && !bus.sop);
    index   <= (bus.sop || header_open) ? '0 : index_next;

    if (bus.sop) begin
      request_open <= (HEADER_WORDS == 1) && (take_write || take_read);
      payload_open <= (HEADER_WORDS == 1) && take_scan;
    end else if (header_open) begin
      request_open <= take_write || take_read;
      payload_open <= take_scan;
    end else begin
      if (status_slot) begin
        request_open <= 1'b0;
      end
      if (payload_last) begin
        payload_open <= 1'b0;
      end
    end
  end

  if (HEADER_WORDS > 1) begin : g_header_flag
    always_ff @(posedge word_clk) begin
      header_open <= bus.sop;
      if (header_open) begin
        read_packet <= bus.data[READ_BIT];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_request <= 1'b0;
    end else begin
      read_request <= header_last && take_read;
    end
  end

  // ==========================================================================
  // Request fields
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

  // WRITE and READ differ in the upper type bit alone
  if (HEADER_WORDS == 1) begin : g_type_first
    always_ff @(posedge header_clk) begin
      read_packet <= bus.data[READ_BIT];
    end
  end

  // One register holds the WRITE data or the READ snapshot, whichever the
  // current packet needs. Each word has its own gate, which opens for the
  // READ request and for its own WRITE data word. The first word loads the
  // output word, which is the bus word in a WRITE and the first READ word
  // with the request, and the other words share its bus and READ terms.
  for (genvar k = 0; k < DATA_WORDS; k++) begin : g_data
    logic                 data_clk;
    logic [BUS_WIDTH-1:0] word;

    mlb_clock_gate u_data_gate (
      .clk_i   (clk),
      .enable_i(read_request || (write_data_word && word_here[k])),
      .clk_o   (data_clk)
    );

    if (k == 0) begin : g_first
      always_ff @(posedge data_clk) begin
        word <= out_word;
      end
    end else begin : g_next
      always_ff @(posedge data_clk) begin
        word <= ({BUS_WIDTH{snapshot_load}} & ctl.rdata[k*BUS_WIDTH+:BUS_WIDTH]) | passed_word;
      end
    end

    assign data[k] = word;

    // only the READ request matters to the refusal
    if (k == DATA_WORDS - 1) begin : g_refused
      always_ff @(posedge data_clk) begin
        read_refused <= ctl.refused;
      end
    end
  end

  assign ctl.rd_req      = read_request;
  assign ctl.wr_req      = status_word && !read_packet;
  assign ctl.addr        = addr;
  assign ctl.wdata       = data;
  assign ctl.overflow    = start_word && bus.mark;

  // ==========================================================================
  // Scan payload
  // ==========================================================================
  assign scan.start      = header_last && take_scan;
  assign scan.capture    = (HEADER_WORDS == 1 && bus.sop) ? bus.data[HEADER_CAPTURE] : capture;
  assign scan.word_valid = payload_word;
  assign scan.last       = payload_word && payload_last;
  assign scan.word_index = index;

  // ==========================================================================
  // Output stage
  // ==========================================================================
  // The bus word passes unless it is idle or a READ data word. The first
  // READ data word can arrive in the cycle of the request itself. The scan
  // host's mask is zero outside payload words, so it only has to clear the
  // bus word and leaves the WRITE data words whole.
  //
  // A start of packet in the cycle of the READ request takes no snapshot.
  // The packet it starts writes or reads the data words before it uses them.
  logic refused_bit;

  assign snapshot_load = read_request && !start_word;
  assign passed_word   = bus.data & ~scan.unload_mask & {BUS_WIDTH{bus.valid && !read_data_word}};
  assign refused_bit   = read_packet ? read_refused : ctl.refused;

  always_comb begin
    out_word = (scan.unload_bits & scan.unload_mask) | passed_word
        | ({BUS_WIDTH{snapshot_load}} & ctl.rdata[BUS_WIDTH-1:0]);
    out_word |= {BUS_WIDTH{read_data_word && !read_request && word_here[0]}} & data[0];
    for (int unsigned k = 1; k < DATA_WORDS; k++) begin
      out_word |= {BUS_WIDTH{read_data_word && word_here[k]}} & data[k];
    end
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

  always_ff @(posedge clk) begin
    sn_out_data <= out_word;
  end

endmodule
