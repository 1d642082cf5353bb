// ============================================================================
// mlb_racc_if.sv : 1500 register-access request crossing
// ============================================================================

interface mlb_racc_if;

  import mlb_pkg::*;

  // WRCK domain, held stable while req is high
  logic                       req;
  logic                       write;
  logic [WORD_ADDR_WIDTH-1:0] addr;
  logic [     DATA_WIDTH-1:0] wdata;

  // clk domain, held stable while ack is high
  logic                       ack;
  logic [     DATA_WIDTH-1:0] rdata;
  logic                       error;

  modport wsp(
      output req,
      output write,
      output addr,
      output wdata,
      input ack,
      input rdata,
      input error
  );

  modport regs(
      input req,
      input write,
      input addr,
      input wdata,
      output ack,
      output rdata,
      output error
  );

endinterface
