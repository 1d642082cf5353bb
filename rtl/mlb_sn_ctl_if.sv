// ============================================================================
// mlb_sn_ctl_if.sv : link to register file requests
// ============================================================================

interface mlb_sn_ctl_if;

  import mlb_sn_pkg::*;

  // --------------------------------------------------------------------------
  // Requests, from mlb_sn_link
  // --------------------------------------------------------------------------
  // rd_req is high in the cycle after the last header word of a READ to this
  // node, wr_req in the cycle the status word of a complete WRITE arrives.
  // addr and wdata are registered and stable while either is high.
  logic                          rd_req;
  logic                          wr_req;
  logic [    REG_ADDR_WIDTH-1:0] addr;
  logic [    REG_DATA_WIDTH-1:0] wdata;
  logic                          overflow;

  // --------------------------------------------------------------------------
  // Answers and framing settings, from mlb_sn_regs
  // --------------------------------------------------------------------------
  // rdata and refused answer in the same cycle as the request.
  logic [    REG_DATA_WIDTH-1:0] rdata;
  logic                          refused;
  logic [PACKET_WORDS_WIDTH-1:0] packet_words;

  modport link(
      output rd_req,
      output wr_req,
      output addr,
      output wdata,
      output overflow,
      input rdata,
      input refused,
      input packet_words
  );

  modport regs(
      input rd_req,
      input wr_req,
      input addr,
      input wdata,
      input overflow,
      output rdata,
      output refused,
      output packet_words
  );

endinterface
