// ============================================================================
// mlb_ls_store_if.sv : scan unit to checkpoint store
// ============================================================================

interface mlb_ls_store_if;

  import mlb_ls_pkg::*;

  // A write or read is taken at the end of the cycle in which it is high,
  // at the store's next word address. Read data is valid in the cycle
  // after the read. crc is the scan unit's running CRC, which the store
  // keeps at a commit, and stored_crc is the kept value.
  logic                   write;
  logic                   read;
  logic [STORE_WIDTH-1:0] wdata;
  logic [STORE_WIDTH-1:0] rdata;
  logic [STORE_WIDTH-1:0] crc;
  logic [STORE_WIDTH-1:0] stored_crc;

  modport scan(output write, output read, output wdata, output crc, input rdata, input stored_crc);

  modport store(input write, input read, input wdata, input crc, output rdata, output stored_crc);

endinterface
