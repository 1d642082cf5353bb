// ============================================================================
// mlb_sn_scan_if.sv : link to scan host payload words
// ============================================================================

interface mlb_sn_scan_if #(
  parameter int unsigned BUS_WIDTH = 16
);

  import mlb_sn_pkg::*;

  // --------------------------------------------------------------------------
  // Payload words, from mlb_sn_link
  // --------------------------------------------------------------------------
  // start is high with the last header word of a SCAN packet, and capture
  // is valid with it. word_valid is
  // high with every payload word at the link input, and last with the word
  // that completes the packet. A packet that is cut short never shows last.
  // word is the bus word at the link input, which the top level connects,
  // so that it does not pass through the link as a port-to-port copy.
  logic                          start;
  logic                          capture;
  logic                          word_valid;
  logic                          last;
  logic [PACKET_WORDS_WIDTH-1:0] word_index;
  logic [         BUS_WIDTH-1:0] word;

  // --------------------------------------------------------------------------
  // Unload bits for the word at the link input, from mlb_sn_scan
  // --------------------------------------------------------------------------
  logic [         BUS_WIDTH-1:0] unload_mask;
  logic [         BUS_WIDTH-1:0] unload_bits;

  modport link(
      output start,
      output capture,
      output word_valid,
      output last,
      output word_index,
      input unload_mask,
      input unload_bits
  );

  modport scan(
      input start,
      input capture,
      input word_valid,
      input last,
      input word_index,
      input word,
      output unload_mask,
      output unload_bits
  );

endinterface
