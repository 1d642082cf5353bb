// ============================================================================
// mlb_sn_link_formal.sv : link framing and commit proof harness
// ============================================================================

module mlb_sn_link_formal
  import mlb_sn_pkg::*;
#(
  parameter int unsigned BUS_WIDTH = 16
) (
  input logic                          clk,
  input logic                          rst_n_in,
  input logic                          in_valid_in,
  input logic                          in_sop_in,
  input logic                          in_mark_in,
  input logic [         BUS_WIDTH-1:0] in_data_in,
  input logic [     NODE_ID_WIDTH-1:0] node_id_in,
  input logic [    REG_DATA_WIDTH-1:0] rdata_in,
  input logic                          refused_in,
  input logic [PACKET_WORDS_WIDTH-1:0] packet_words_in,
  input logic [         BUS_WIDTH-1:0] unload_mask_in,
  input logic [         BUS_WIDTH-1:0] unload_bits_in
);

  localparam int unsigned HEADER_WORDS = (BUS_WIDTH < HEADER_WIDTH) ? HEADER_WIDTH / BUS_WIDTH : 1;
  localparam int unsigned DATA_WORDS = REG_DATA_WIDTH / BUS_WIDTH;
  localparam int unsigned DATA_INDEX_WIDTH = (DATA_WORDS > 1) ? $clog2(DATA_WORDS) : 1;
  localparam int unsigned POSITION_WIDTH = 7;
  localparam logic [POSITION_WIDTH-1:0] POSITION_NONE = '1;
  localparam logic [POSITION_WIDTH-1:0] HEADER_END = POSITION_WIDTH'(HEADER_WORDS - 1);
  localparam logic [POSITION_WIDTH-1:0] DATA_FIRST = POSITION_WIDTH'(HEADER_WORDS);
  localparam logic [POSITION_WIDTH-1:0] STATUS_POSITION =
      POSITION_WIDTH'(HEADER_WORDS + DATA_WORDS);

  // ==========================================================================
  // Registered stimulus
  // ==========================================================================
  // The proof runs with multiclock on, because the link clocks some flops
  // through clock gates. Every free input is taken at the rising clk edge,
  // so that it moves as a flop output would.
  logic                          rst_n;
  logic                          in_valid;
  logic                          in_sop;
  logic                          in_mark;
  logic [         BUS_WIDTH-1:0] in_data;
  logic [     NODE_ID_WIDTH-1:0] node_id;
  logic [    REG_DATA_WIDTH-1:0] rdata;
  logic                          refused;
  logic [PACKET_WORDS_WIDTH-1:0] packet_words;
  logic [         BUS_WIDTH-1:0] unload_mask;
  logic [         BUS_WIDTH-1:0] unload_bits;

  always_ff @(posedge clk) begin
    rst_n        <= rst_n_in;
    in_valid     <= in_valid_in;
    in_sop       <= in_sop_in;
    in_mark      <= in_mark_in;
    in_data      <= in_data_in;
    node_id      <= node_id_in;
    rdata        <= rdata_in;
    refused      <= refused_in;
    packet_words <= packet_words_in;
    unload_mask  <= unload_mask_in;
    unload_bits  <= unload_bits_in;
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_sn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) bus_if ();
  mlb_sn_ctl_if ctl_if ();
  mlb_sn_scan_if #(.BUS_WIDTH(BUS_WIDTH)) scan_if ();

  logic                 out_valid;
  logic                 out_sop;
  logic [BUS_WIDTH-1:0] out_data;

  assign bus_if.valid        = in_valid;
  assign bus_if.sop          = in_sop;
  assign bus_if.mark         = in_mark;
  assign bus_if.data         = in_data;
  assign ctl_if.rdata        = rdata;
  assign ctl_if.refused      = refused;
  assign ctl_if.packet_words = packet_words;
  assign scan_if.unload_mask = unload_mask;
  assign scan_if.unload_bits = unload_bits;

  mlb_sn_link #(
    .BUS_WIDTH(BUS_WIDTH)
  ) u_link (
    .clk         (clk),
    .rst_n       (rst_n),
    .node_id     (node_id),
    .bus         (bus_if.sink),
    .ctl         (ctl_if.link),
    .scan        (scan_if.link),
    .sn_out_valid(out_valid),
    .sn_out_sop  (out_sop),
    .sn_out_data (out_data)
  );

  // ==========================================================================
  // Reference framing
  // ==========================================================================
  // Packets are framed by counting valid words from the last start of
  // packet, independently of the link's state machine.
  logic [  POSITION_WIDTH-1:0]                position;
  logic [  POSITION_WIDTH-1:0]                here;
  logic [  POSITION_WIDTH-1:0]                offset;
  logic [    HEADER_WIDTH-1:0]                header;
  logic [    HEADER_WIDTH-1:0]                packet_header;
  logic                                       framed;
  logic                                       header_word;
  logic                                       header_read;
  logic                                       is_write;
  logic                                       is_read;
  logic                                       is_scan;
  logic                                       model_start;
  logic                                       model_payload;
  logic                                       model_last;
  logic                                       model_write_word;
  logic                                       model_read_word;
  logic                                       model_status;
  logic                                       model_write;
  logic                                       read_due;
  logic [  REG_DATA_WIDTH-1:0]                snapshot;
  logic                                       snapshot_refused;
  logic [  REG_DATA_WIDTH-1:0]                write_data;
  logic [  REG_DATA_WIDTH-1:0]                read_source;
  logic [       BUS_WIDTH-1:0]                expected_word;
  logic [DATA_INDEX_WIDTH-1:0]                data_index;
  logic [      DATA_WORDS-1:0][BUS_WIDTH-1:0] source_words;
  logic                                       expected_valid;
  logic                                       expected_sop;
  logic [       BUS_WIDTH-1:0]                expected_data;

  assign here   = in_sop ? '0 : position;
  assign offset = here - DATA_FIRST;

  if (HEADER_WORDS > 1) begin : g_header_two_words
    logic [7:0] header_low;

    always_ff @(posedge clk) begin
      if (in_valid && in_sop) begin
        header_low <= in_data[7:0];
      end
    end

    assign header = {in_data[7:0], header_low};
  end else begin : g_header_one_word
    assign header = in_data[HEADER_WIDTH-1:0];
  end

  assign header_word = in_valid && (here == HEADER_END);
  assign header_read = header[HEADER_TYPE_LSB+:TYPE_WIDTH] == PKT_READ
                    && header[HEADER_NODE_LSB+:NODE_ID_WIDTH] == node_id;

  assign is_write = packet_header[HEADER_TYPE_LSB+:TYPE_WIDTH] == PKT_WRITE
                 && (packet_header[HEADER_NODE_LSB+:NODE_ID_WIDTH] == node_id
                     || packet_header[HEADER_NODE_LSB+:NODE_ID_WIDTH] == NODE_BROADCAST);
  assign is_read = packet_header[HEADER_TYPE_LSB+:TYPE_WIDTH] == PKT_READ
                && packet_header[HEADER_NODE_LSB+:NODE_ID_WIDTH] == node_id;
  assign is_scan = packet_header[HEADER_TYPE_LSB+:TYPE_WIDTH] == PKT_SCAN;

  assign model_start = header_word && header[HEADER_TYPE_LSB+:TYPE_WIDTH] == PKT_SCAN;
  assign model_payload = in_valid && !in_sop && is_scan && here >= DATA_FIRST
                      && offset < POSITION_WIDTH'(packet_words);
  assign model_last = model_payload && offset == POSITION_WIDTH'(packet_words) - 1'b1;
  assign model_write_word = in_valid && !in_sop && is_write && here >= DATA_FIRST
                         && here < STATUS_POSITION;
  assign model_read_word = in_valid && !in_sop && is_read && here >= DATA_FIRST
                        && here < STATUS_POSITION;
  assign model_status = in_valid && !in_sop && (is_write || is_read) && here == STATUS_POSITION;
  assign model_write = model_status && is_write;

  assign read_source = read_due ? rdata : snapshot;
  assign source_words = read_source;

  // a data word's offset is below DATA_WORDS, so its low bits index it
  if (DATA_WORDS > 1) begin : g_data_index
    assign data_index = offset[DATA_INDEX_WIDTH-1:0];
  end else begin : g_data_index_zero
    assign data_index = '0;
  end

  always_comb begin
    expected_word = (in_data & ~unload_mask) | (unload_bits & unload_mask);
    if (model_read_word) begin
      expected_word = source_words[data_index];
    end
    if (model_status) begin
      expected_word[STATUS_TAKEN] = 1'b1;
      expected_word[STATUS_REFUSED] = in_data[STATUS_REFUSED]
                                   | (is_read ? snapshot_refused : refused);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed         <= 1'b0;
      position       <= POSITION_NONE;
      read_due       <= 1'b0;
      expected_valid <= 1'b0;
      expected_sop   <= 1'b0;
    end else begin
      if (in_valid && in_sop) begin
        framed   <= 1'b1;
        position <= POSITION_WIDTH'(1);
      end else if (in_valid && position != POSITION_NONE) begin
        position <= position + 1'b1;
      end
      read_due       <= header_word && header_read;
      expected_valid <= in_valid && (in_sop || framed);
      expected_sop   <= in_sop;
    end
  end

  always_ff @(posedge clk) begin
    expected_data <= expected_word;
    if (header_word) begin
      packet_header <= header;
    end
    if (read_due) begin
      snapshot         <= rdata;
      snapshot_refused <= refused;
    end
  end

  for (genvar k = 0; k < DATA_WORDS; k++) begin : g_write_data
    always_ff @(posedge clk) begin
      if (model_write_word && data_index == DATA_INDEX_WIDTH'(k)) begin
        write_data[k*BUS_WIDTH+:BUS_WIDTH] <= in_data;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic                          started = 1'b0;
  logic                          reset_seen = 1'b0;
  logic [     NODE_ID_WIDTH-1:0] node_id_q = '0;
  logic [PACKET_WORDS_WIDTH-1:0] packet_words_q = '0;

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    node_id_q      <= node_id;
    packet_words_q <= packet_words;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // The clock moves in every formal step, so that an induction window of N
  // steps spans N/2 clk cycles.
  logic [31:0] clk_past;

  mlb_step_formal u_step (
    .value     (32'(clk)),
    .value_past(clk_past)
  );

  always_comb begin
    if (started) begin
      assume (clk != clk_past[0]);
    end
  end

  // node_id is a strap and PACKET_WORDS is never written to zero. The scan
  // host drives the unload mask only on payload words.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (node_id == node_id_q);
      assume (packet_words == packet_words_q);
    end
    assume (packet_words != '0);
    if (!model_payload) begin
      assume (unload_mask == '0);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (reset_seen) begin
      forward_after_one_cycle : assert (out_valid == expected_valid);
      forward_keeps_sop : assert (!out_valid || out_sop == expected_sop);
      forward_only_input_words : assert (!out_valid || out_data == expected_data);

      write_only_complete : assert (ctl_if.wr_req == model_write);
      read_after_header : assert (ctl_if.rd_req == read_due);
      request_address :
      assert (!(ctl_if.rd_req || ctl_if.wr_req)
              || ctl_if.addr == packet_header[HEADER_REG_LSB+:REG_ADDR_WIDTH]);
      write_data_collected : assert (!ctl_if.wr_req || ctl_if.wdata == write_data);
      overflow_on_marked_start : assert (ctl_if.overflow == (in_valid && in_sop && in_mark));

      scan_start_on_header : assert (scan_if.start == model_start);
      scan_words_of_payload : assert (scan_if.word_valid == model_payload);
      scan_last_only_complete : assert (scan_if.last == model_last);
      scan_word_index :
      assert (!scan_if.word_valid || scan_if.word_index == PACKET_WORDS_WIDTH'(offset));
      scan_capture_flag : assert (!scan_if.start || scan_if.capture == header[HEADER_CAPTURE]);
      scan_capture_held :
      assert (!scan_if.word_valid || scan_if.capture == packet_header[HEADER_CAPTURE]);
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // Relations between the link's counters and registers and the reference
  // state. They hold in every reachable state and speed up the proof.
  // Framing states, decoded from the link's packet flags. The index reaches
  // DATA_WORDS with the status word.
  localparam logic [2:0] STATE_BLOCK = 3'd0;
  localparam logic [2:0] STATE_IDLE = 3'd1;
  localparam logic [2:0] STATE_HEADER = 3'd2;
  localparam logic [2:0] STATE_WRITE_DATA = 3'd3;
  localparam logic [2:0] STATE_WRITE_STATUS = 3'd4;
  localparam logic [2:0] STATE_READ_DATA = 3'd5;
  localparam logic [2:0] STATE_READ_STATUS = 3'd6;
  localparam logic [2:0] STATE_PAYLOAD = 3'd7;
  localparam int unsigned STATUS_BIT = $clog2(DATA_WORDS);

  logic                                     open_data;
  logic                                     open_payload;
  logic                                     read_held;
  logic [POSITION_WIDTH-1:0]                position_offset;
  logic [    DATA_WORDS-1:0][BUS_WIDTH-1:0] held_words;
  logic [    DATA_WORDS-1:0][BUS_WIDTH-1:0] written_words;
  logic [               2:0]                link_state;
  logic [               2:0]                link_flags;

  always_comb begin
    if (u_link.blocked) begin
      link_state = STATE_BLOCK;
    end else if (u_link.header_open) begin
      link_state = STATE_HEADER;
    end else if (u_link.request_open && u_link.read_packet) begin
      link_state = u_link.index[STATUS_BIT] ? STATE_READ_STATUS : STATE_READ_DATA;
    end else if (u_link.request_open) begin
      link_state = u_link.index[STATUS_BIT] ? STATE_WRITE_STATUS : STATE_WRITE_DATA;
    end else if (u_link.payload_open) begin
      link_state = STATE_PAYLOAD;
    end else begin
      link_state = STATE_IDLE;
    end
  end

  assign link_flags = {u_link.header_open, u_link.request_open, u_link.payload_open};
  assign position_offset = position - DATA_FIRST;
  assign open_data = framed && (is_write || is_read) && position >= DATA_FIRST
                  && position < STATUS_POSITION;
  assign open_payload = framed && is_scan && position >= DATA_FIRST
                     && position_offset < POSITION_WIDTH'(packet_words);
  assign read_held = framed && is_read && position >= DATA_FIRST && position <= STATUS_POSITION;
  assign held_words = u_link.data;
  assign written_words = write_data;

  always_comb begin
    if (reset_seen && rst_n) begin
      lemma_position : assert (framed ? position != '0 : position == POSITION_NONE);
      lemma_blocked : assert (framed == (link_state != STATE_BLOCK));
      lemma_header :
      assert ((link_state == STATE_HEADER)
                             == (HEADER_WORDS > 1 && framed && position == POSITION_WIDTH'(1)));
      lemma_write_data : assert ((link_state == STATE_WRITE_DATA) == (open_data && is_write));
      lemma_read_data : assert ((link_state == STATE_READ_DATA) == (open_data && is_read));
      lemma_write_status :
      assert ((link_state == STATE_WRITE_STATUS)
              == (framed && is_write && position == STATUS_POSITION));
      lemma_read_status :
      assert ((link_state == STATE_READ_STATUS)
              == (framed && is_read && position == STATUS_POSITION));
      lemma_payload : assert ((link_state == STATE_PAYLOAD) == open_payload);
      lemma_flags : assert (u_link.blocked || (link_flags & (link_flags - 1'b1)) == '0);
      lemma_data_index :
      assert (!open_data || u_link.index == PACKET_WORDS_WIDTH'(position_offset));
      lemma_status_index :
      assert (!(framed && (is_write || is_read) && position == STATUS_POSITION)
              || u_link.index == PACKET_WORDS_WIDTH'(DATA_WORDS));
      lemma_payload_index :
      assert (!open_payload || u_link.index == PACKET_WORDS_WIDTH'(position_offset));
      lemma_snapshot :
      assert (!(read_held && !read_due)
              || (u_link.data == snapshot && u_link.read_refused == snapshot_refused));
      lemma_header_index : assert (!(framed && position < DATA_FIRST) || u_link.index == '0);
      lemma_header_low :
      assert (!(HEADER_WORDS > 1 && framed && position == POSITION_WIDTH'(1))
              || (u_link.addr == header[HEADER_REG_LSB+:REG_ADDR_WIDTH]
                  && u_link.capture == header[HEADER_CAPTURE]));
      lemma_header_fields :
      assert (!(framed && position >= DATA_FIRST)
              || (u_link.addr == packet_header[HEADER_REG_LSB+:REG_ADDR_WIDTH]
                  && u_link.capture == packet_header[HEADER_CAPTURE]));
    end
  end

  for (genvar k = 0; k < DATA_WORDS; k++) begin : g_lemma_write_words
    always_comb begin
      if (reset_seen && rst_n) begin
        lemma_write_words :
        assert (!(framed && is_write && position > DATA_FIRST + k && position <= STATUS_POSITION)
                || held_words[k] == written_words[k]);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (reset_seen && rst_n) begin
      cover_write_commit : cover (ctl_if.wr_req && !refused);
      cover_read_status : cover (model_status && is_read && out_valid);
      cover_read_back_to_back : cover (ctl_if.rd_req && model_read_word);
      cover_scan_last : cover (scan_if.last && packet_words > PACKET_WORDS_WIDTH'(1));
      cover_short_write :
      cover (in_valid && in_sop && is_write && position > DATA_FIRST
             && position <= STATUS_POSITION);
    end
  end

endmodule
