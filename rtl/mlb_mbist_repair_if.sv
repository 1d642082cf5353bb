// ============================================================================
// mlb_mbist_repair_if.sv : register file to repair registers
// ============================================================================

interface mlb_mbist_repair_if;

  import mlb_sn_pkg::*;

  // --------------------------------------------------------------------------
  // Staging access and apply, from mlb_sn_regs
  // --------------------------------------------------------------------------
  // index names a staging register as memory * 2 + (0 rows, 1 columns).
  // apply copies every staging stage into its active stage. The chain holds
  // while bist_active is high.
  logic [ MEM_INDEX_WIDTH:0] index;
  logic                      write;
  logic [REG_DATA_WIDTH-1:0] wdata;
  logic                      apply;
  logic                      bist_active;

  // --------------------------------------------------------------------------
  // Staging contents and chain state, from mlb_mbist_repair
  // --------------------------------------------------------------------------
  logic [REG_DATA_WIDTH-1:0] rdata;
  logic                      wdata_valid;
  logic                      shifting;

  modport regs(
      output index,
      output write,
      output wdata,
      output apply,
      output bist_active,
      input rdata,
      input wdata_valid,
      input shifting
  );

  modport repair(
      input index,
      input write,
      input wdata,
      input apply,
      input bist_active,
      output rdata,
      output wdata_valid,
      output shifting
  );

endinterface
