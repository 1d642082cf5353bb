// ============================================================================
// mlb_sn_link_chk.sv : bus stage, framing and request assertions
// ============================================================================

module mlb_sn_link_chk
  import mlb_sn_pkg::*;
#(
  parameter int unsigned BUS_WIDTH = 16
) (
  input logic clk,
  input logic rst_n,

  // input words and strap
  input logic                     in_valid,
  input logic                     in_sop,
  input logic                     in_mark,
  input logic [    BUS_WIDTH-1:0] in_data,
  input logic [NODE_ID_WIDTH-1:0] node_id,

  // register file
  input logic                          rd_req,
  input logic                          wr_req,
  input logic [    REG_ADDR_WIDTH-1:0] addr,
  input logic [    REG_DATA_WIDTH-1:0] wdata,
  input logic                          overflow,
  input logic [    REG_DATA_WIDTH-1:0] rdata,
  input logic                          refused,
  input logic [PACKET_WORDS_WIDTH-1:0] packet_words,

  // scan host
  input logic                          start,
  input logic                          capture,
  input logic                          word_valid,
  input logic                          last,
  input logic [PACKET_WORDS_WIDTH-1:0] word_index,
  input logic [         BUS_WIDTH-1:0] unload_mask,
  input logic [         BUS_WIDTH-1:0] unload_bits,

  // output words
  input logic                 out_valid,
  input logic                 out_sop,
  input logic [BUS_WIDTH-1:0] out_data,

  // link state
  input logic                          link_blocked,
  input logic                          link_header_open,
  input logic                          link_request_open,
  input logic                          link_payload_open,
  input logic                          link_read_packet,
  input logic [PACKET_WORDS_WIDTH-1:0] link_index,
  input logic [    REG_DATA_WIDTH-1:0] link_data,
  input logic                          link_read_refused,
  input logic [    REG_ADDR_WIDTH-1:0] link_addr,
  input logic                          link_capture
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

  // The helper state below frames packets by counting valid words from the
  // last start of packet, independently of the link's state machine.

  // ==========================================================================
  // Helper state
  // ==========================================================================
  localparam int unsigned HEADER_WORDS = (BUS_WIDTH < HEADER_WIDTH) ? HEADER_WIDTH / BUS_WIDTH : 1;
  localparam int unsigned DATA_WORDS = REG_DATA_WIDTH / BUS_WIDTH;
  localparam int unsigned DATA_INDEX_WIDTH = (DATA_WORDS > 1) ? $clog2(DATA_WORDS) : 1;
  localparam int unsigned POSITION_WIDTH = 7;
  localparam logic [POSITION_WIDTH-1:0] POSITION_NONE = '1;
  localparam logic [POSITION_WIDTH-1:0] HEADER_END = POSITION_WIDTH'(HEADER_WORDS - 1);
  localparam logic [POSITION_WIDTH-1:0] STATUS_POSITION =
      POSITION_WIDTH'(HEADER_WORDS + DATA_WORDS);

  logic                                       framed;
  logic [  POSITION_WIDTH-1:0]                position;
  logic [  POSITION_WIDTH-1:0]                here;
  logic [    HEADER_WIDTH-1:0]                header;
  logic [    HEADER_WIDTH-1:0]                packet_header;
  logic [  POSITION_WIDTH-1:0]                offset;
  logic                                       header_word;
  logic                                       header_read;
  logic                                       is_write;
  logic                                       is_read;
  logic                                       is_scan;
  logic                                       model_start;
  logic                                       model_payload;
  logic                                       model_last;
  logic                                       model_read_word;
  logic                                       model_status;
  logic                                       model_write;
  logic                                       write_word;
  logic                                       read_due;
  logic [  REG_DATA_WIDTH-1:0]                snapshot;
  logic                                       snapshot_refused;
  logic [  REG_DATA_WIDTH-1:0]                write_data;
  logic [       BUS_WIDTH-1:0]                expected_word;
  logic [DATA_INDEX_WIDTH-1:0]                data_index;
  logic [      DATA_WORDS-1:0][BUS_WIDTH-1:0] source_words;
  logic                                       expected_valid;
  logic                                       expected_sop;
  logic [       BUS_WIDTH-1:0]                expected_data;
  logic [  REG_DATA_WIDTH-1:0]                read_source;

  assign here   = in_sop ? '0 : position;
  assign offset = here - POSITION_WIDTH'(HEADER_WORDS);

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
  assign model_payload = in_valid && !in_sop && is_scan && here >= POSITION_WIDTH'(HEADER_WORDS)
                      && offset < POSITION_WIDTH'(packet_words);
  assign model_last = model_payload && offset == POSITION_WIDTH'(packet_words) - 1'b1;
  assign model_read_word = in_valid && !in_sop && is_read && here >= POSITION_WIDTH'(HEADER_WORDS)
                        && here < STATUS_POSITION;
  assign model_status = in_valid && !in_sop && (is_write || is_read) && here == STATUS_POSITION;
  assign model_write = model_status && is_write;
  assign write_word = in_valid && !in_sop && is_write && here >= POSITION_WIDTH'(HEADER_WORDS)
                   && here < STATUS_POSITION;

  // the READ data source is the register file's answer in the request cycle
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
      if (write_word && data_index == DATA_INDEX_WIDTH'(k)) begin
        write_data[k*BUS_WIDTH+:BUS_WIDTH] <= in_data;
      end
    end
  end

  // ==========================================================================
  // Bus stage, framing and order
  // ==========================================================================
  forward_after_one_cycle :
  assert property (@(posedge clk) disable iff (!checking) out_valid == expected_valid);

  forward_keeps_sop :
  assert property (@(posedge clk) disable iff (!checking) out_valid |-> out_sop == expected_sop);

  forward_only_input_words :
  assert property (@(posedge clk) disable iff (!checking) out_valid |-> out_data == expected_data);

  // ==========================================================================
  // Requests to the register file
  // ==========================================================================
  write_only_complete :
  assert property (@(posedge clk) disable iff (!checking) wr_req == model_write);

  read_after_header :
  assert property (@(posedge clk) disable iff (!checking) rd_req == read_due);

  request_address :
  assert property (@(posedge clk) disable iff (!checking)
    rd_req || wr_req |-> addr == packet_header[HEADER_REG_LSB+:REG_ADDR_WIDTH]);

  write_data_collected :
  assert property (@(posedge clk) disable iff (!checking) wr_req |-> wdata == write_data);

  requests_apart :
  assert property (@(posedge clk) disable iff (!checking) !(rd_req && wr_req));

  overflow_on_marked_start :
  assert property (@(posedge clk) disable iff (!checking) overflow == (in_valid && in_sop && in_mark));

  // ==========================================================================
  // Scan payload
  // ==========================================================================
  scan_start_on_header :
  assert property (@(posedge clk) disable iff (!checking) start == model_start);

  scan_words_of_payload :
  assert property (@(posedge clk) disable iff (!checking) word_valid == model_payload);

  scan_last_only_complete :
  assert property (@(posedge clk) disable iff (!checking) last == model_last);

  scan_word_index :
  assert property (@(posedge clk) disable iff (!checking)
    word_valid |-> word_index == PACKET_WORDS_WIDTH'(offset));

  scan_capture_flag :
  assert property (@(posedge clk) disable iff (!checking) start |-> capture == header[HEADER_CAPTURE]);

  scan_capture_held :
  assert property (@(posedge clk) disable iff (!checking)
    word_valid |-> capture == packet_header[HEADER_CAPTURE]);

  // the scan host inserts only into payload words
  unload_only_payload :
  assert property (@(posedge clk) disable iff (!checking) !word_valid |-> unload_mask == '0);

  // ==========================================================================
  // Link state against the reference framing
  // ==========================================================================
  // The link frames with packet flags and its index, which reaches
  // DATA_WORDS with the status word. The flags mean nothing while blocked.
  localparam int unsigned STATUS_BIT = $clog2(DATA_WORDS);
  localparam logic [POSITION_WIDTH-1:0] DATA_FIRST = POSITION_WIDTH'(HEADER_WORDS);

  logic                      open_data;
  logic                      open_payload;
  logic [POSITION_WIDTH-1:0] position_offset;
  logic                      link_header;
  logic                      link_request;
  logic                      link_write_data;
  logic                      link_read_data;
  logic                      link_write_status;
  logic                      link_read_status;
  logic                      link_payload;

  assign position_offset = position - DATA_FIRST;
  assign open_data = framed && (is_write || is_read) && position >= DATA_FIRST
                  && position < STATUS_POSITION;
  assign open_payload = framed && is_scan && position >= DATA_FIRST
                     && position_offset < POSITION_WIDTH'(packet_words);

  assign link_header = !link_blocked && link_header_open;
  assign link_request = !link_blocked && link_request_open;
  assign link_write_data = link_request && !link_read_packet && !link_index[STATUS_BIT];
  assign link_read_data = link_request && link_read_packet && !link_index[STATUS_BIT];
  assign link_write_status = link_request && !link_read_packet && link_index[STATUS_BIT];
  assign link_read_status = link_request && link_read_packet && link_index[STATUS_BIT];
  assign link_payload = !link_blocked && link_payload_open;

  reference_position :
  assert property (@(posedge clk) disable iff (!checking)
    framed ? position != '0 : position == POSITION_NONE);

  state_blocked :
  assert property (@(posedge clk) disable iff (!checking) framed == !link_blocked);

  state_header :
  assert property (@(posedge clk) disable iff (!checking) link_header == (
      HEADER_WORDS > 1 && framed && position == POSITION_WIDTH'(1)));

  state_write_data :
  assert property (@(posedge clk) disable iff (!checking)
    link_write_data == (open_data && is_write));

  state_read_data :
  assert property (@(posedge clk) disable iff (!checking) link_read_data == (open_data && is_read));

  state_write_status :
  assert property (@(posedge clk) disable iff (!checking)
    link_write_status == (framed && is_write && position == STATUS_POSITION));

  state_read_status :
  assert property (@(posedge clk) disable iff (!checking)
    link_read_status == (framed && is_read && position == STATUS_POSITION));

  state_payload :
  assert property (@(posedge clk) disable iff (!checking) link_payload == open_payload);

  index_in_packet :
  assert property (@(posedge clk) disable iff (!checking)
    open_data || open_payload |-> link_index == PACKET_WORDS_WIDTH'(position_offset));

  index_in_header :
  assert property (@(posedge clk) disable iff (!checking)
    framed && position < DATA_FIRST |-> link_index == '0);

  snapshot_held :
  assert property (@(posedge clk) disable iff (!checking)
    framed && is_read && !read_due && position >= DATA_FIRST && position <= STATUS_POSITION
      |-> link_data == snapshot && link_read_refused == snapshot_refused);

  header_fields_held :
  assert property (@(posedge clk) disable iff (!checking) framed && position >= DATA_FIRST |->
      link_addr == packet_header[HEADER_REG_LSB+:REG_ADDR_WIDTH]
      && link_capture == packet_header[HEADER_CAPTURE]);

  for (genvar k = 0; k < DATA_WORDS; k++) begin : g_write_words_held
    write_words_held :
    assert property (@(posedge clk) disable iff (!checking)
      framed && is_write && position > DATA_FIRST + k && position <= STATUS_POSITION
        |-> link_data[k*BUS_WIDTH+:BUS_WIDTH] == write_data[k*BUS_WIDTH+:BUS_WIDTH]);
  end

endmodule

bind mlb_sn_link mlb_sn_link_chk #(
  .BUS_WIDTH(BUS_WIDTH)
) u_mlb_sn_link_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .in_valid         (bus.valid),
  .in_sop           (bus.sop),
  .in_mark          (bus.mark),
  .in_data          (bus.data),
  .node_id          (node_id),
  .rd_req           (ctl.rd_req),
  .wr_req           (ctl.wr_req),
  .addr             (ctl.addr),
  .wdata            (ctl.wdata),
  .overflow         (ctl.overflow),
  .rdata            (ctl.rdata),
  .refused          (ctl.refused),
  .packet_words     (ctl.packet_words),
  .start            (scan.start),
  .capture          (scan.capture),
  .word_valid       (scan.word_valid),
  .last             (scan.last),
  .word_index       (scan.word_index),
  .unload_mask      (scan.unload_mask),
  .unload_bits      (scan.unload_bits),
  .out_valid        (sn_out_valid),
  .out_sop          (sn_out_sop),
  .out_data         (sn_out_data),
  .link_blocked     (blocked),
  .link_header_open (header_open),
  .link_request_open(request_open),
  .link_payload_open(payload_open),
  .link_read_packet (read_packet),
  .link_index       (index),
  .link_data        (data),
  .link_read_refused(read_refused),
  .link_addr        (addr),
  .link_capture     (capture)
);
