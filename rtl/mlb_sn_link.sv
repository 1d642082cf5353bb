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

  // Field offsets in the word that completes the header. At BUS_WIDTH 8
  // that is the second word, which carries header bits 15:8.
  localparam int unsigned UPPER_SHIFT = (HEADER_WORDS - 1) * BUS_WIDTH;
  localparam int unsigned TYPE_LSB = HEADER_TYPE_LSB - UPPER_SHIFT;
  localparam int unsigned NODE_LSB = HEADER_NODE_LSB - UPPER_SHIFT;

  typedef enum logic [2:0] {
    LINK_BLOCK,
    LINK_IDLE,
    LINK_HEADER,
    LINK_WRITE_DATA,
    LINK_WRITE_STATUS,
    LINK_READ_DATA,
    LINK_READ_STATUS,
    LINK_PAYLOAD
  } link_state_e;

  link_state_e                                         state;
  link_state_e                                         state_next;
  link_state_e                                         header_state;
  logic        [PACKET_WORDS_WIDTH-1:0]                index;
  logic        [PACKET_WORDS_WIDTH-1:0]                index_next;
  logic        [PACKET_WORDS_WIDTH-1:0]                index_carry;
  logic        [    REG_ADDR_WIDTH-1:0]                addr;
  logic                                                capture;
  logic                                                read_request;
  logic                                                read_refused;
  logic        [        DATA_WORDS-1:0][BUS_WIDTH-1:0] data;

  // ==========================================================================
  // Word classes
  // ==========================================================================
  logic                                                start_word;
  logic                                                next_word;
  logic                                                header_last;
  logic                                                write_data_word;
  logic                                                read_data_word;
  logic                                                status_word;
  logic                                                payload_word;
  logic                                                data_last;
  logic                                                payload_last;

  assign start_word      = bus.valid && bus.sop;
  assign next_word       = bus.valid && !bus.sop;

  assign write_data_word = next_word && (state == LINK_WRITE_DATA);
  assign read_data_word  = next_word && (state == LINK_READ_DATA);
  assign status_word     = next_word && (state == LINK_WRITE_STATUS || state == LINK_READ_STATUS);
  assign payload_word    = next_word && (state == LINK_PAYLOAD);

  if (HEADER_WORDS > 1) begin : g_header_two_words
    assign header_last = next_word && (state == LINK_HEADER);
  end else begin : g_header_one_word
    assign header_last = start_word;
  end

  if (DATA_WORDS > 1) begin : g_data_words
    assign data_last = &index[DATA_INDEX_WIDTH-1:0];
  end else begin : g_data_word
    assign data_last = 1'b1;
  end

  // ripple increment
  always_comb begin
    logic carry;
    carry = 1'b1;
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

  always_comb begin
    if (take_write) begin
      header_state = LINK_WRITE_DATA;
    end else if (take_read) begin
      header_state = LINK_READ_DATA;
    end else if (header_type == PKT_SCAN) begin
      header_state = LINK_PAYLOAD;
    end else begin
      header_state = LINK_IDLE;
    end
  end

  // ==========================================================================
  // Framing
  // ==========================================================================
  // A start of packet restarts framing in every state, which drops a packet
  // that is still incomplete.
  always_comb begin
    state_next = state;
    if (start_word) begin
      state_next = (HEADER_WORDS > 1) ? LINK_HEADER : header_state;
    end else if (next_word) begin
      unique case (state)
        LINK_HEADER:                         state_next = header_state;
        LINK_WRITE_DATA:                     if (data_last) state_next = LINK_WRITE_STATUS;
        LINK_READ_DATA:                      if (data_last) state_next = LINK_READ_STATUS;
        LINK_WRITE_STATUS, LINK_READ_STATUS: state_next = LINK_IDLE;
        LINK_PAYLOAD:                        if (payload_last) state_next = LINK_IDLE;
        default:                             state_next = state;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= LINK_BLOCK;
      index        <= '0;
      read_request <= 1'b0;
    end else begin
      state <= state_next;
      if (start_word) begin
        index <= '0;
      end else if (write_data_word || read_data_word || payload_word) begin
        index <= index_next;
      end
      read_request <= header_last && take_read;
    end
  end

  // ==========================================================================
  // Request fields
  // ==========================================================================
  // One register holds the WRITE data or the READ snapshot, whichever the
  // current packet needs.
  always_ff @(posedge clk) begin
    if (start_word) begin
      capture <= bus.data[HEADER_CAPTURE];
      addr    <= bus.data[HEADER_REG_LSB+:REG_ADDR_WIDTH];
    end
    if (read_request) begin
      read_refused <= ctl.refused;
    end
  end

  for (genvar k = 0; k < DATA_WORDS; k++) begin : g_data
    always_ff @(posedge clk) begin
      if (read_request) begin
        data[k] <= ctl.rdata[k*BUS_WIDTH+:BUS_WIDTH];
      end else if (write_data_word && index[DATA_INDEX_WIDTH-1:0] == DATA_INDEX_WIDTH'(k)) begin
        data[k] <= bus.data;
      end
    end
  end

  assign ctl.rd_req      = read_request;
  assign ctl.wr_req      = next_word && (state == LINK_WRITE_STATUS);
  assign ctl.addr        = addr;
  assign ctl.wdata       = data;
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
  logic [BUS_WIDTH-1:0] held_word;
  logic [BUS_WIDTH-1:0] read_word;
  logic [BUS_WIDTH-1:0] out_word;
  logic                 refused_bit;

  if (DATA_WORDS > 1) begin : g_held_words
    assign held_word = data[index[DATA_INDEX_WIDTH-1:0]];
  end else begin : g_held_word
    assign held_word = data[0];
  end

  // the first data word can arrive in the cycle of the request itself
  assign read_word   = read_request ? ctl.rdata[BUS_WIDTH-1:0] : held_word;
  assign refused_bit = (state == LINK_READ_STATUS) ? read_refused : ctl.refused;

  always_comb begin
    out_word = (bus.data & ~scan.unload_mask) | (scan.unload_bits & scan.unload_mask);
    if (read_data_word) begin
      out_word = read_word;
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
      sn_out_valid <= bus.valid && (bus.sop || state != LINK_BLOCK);
      sn_out_sop   <= bus.sop;
    end
  end

  always_ff @(posedge clk) begin
    sn_out_data <= out_word;
  end

endmodule
