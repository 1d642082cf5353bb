// ============================================================================
// mlb_mbist_mem_if.sv : March engine to memory collars
// ============================================================================

interface mlb_mbist_mem_if #(
  parameter int unsigned NUM_MEMS   = 2,
  parameter int unsigned ADDR_WIDTH = 10,
  parameter int unsigned DATA_WIDTH = 32
);

  import mlb_sn_pkg::*;

  // --------------------------------------------------------------------------
  // Operations, from mlb_mbist_seq
  // --------------------------------------------------------------------------
  // One operation per cycle on the memory named by sel. cmp_valid and
  // expected reach the collar named by cmp_sel in the cycle after its read
  // data register has loaded.
  logic [MEM_INDEX_WIDTH-1:0] sel;
  logic                       en;
  logic                       we;
  logic [     ADDR_WIDTH-1:0] addr;
  logic [     DATA_WIDTH-1:0] wdata;
  logic [MEM_INDEX_WIDTH-1:0] cmp_sel;
  logic                       cmp_valid;
  logic [     DATA_WIDTH-1:0] expected;

  // --------------------------------------------------------------------------
  // Compare results, from each mlb_mbist_collar
  // --------------------------------------------------------------------------
  // Failing bits in the cycle of cmp_valid, zero otherwise and in reset.
  // Each collar drives its own entry through a port.
  logic [     DATA_WIDTH-1:0] fail_bits [NUM_MEMS];

  modport seq(
      output sel,
      output en,
      output we,
      output addr,
      output wdata,
      output cmp_sel,
      output cmp_valid,
      output expected,
      input fail_bits
  );

  modport collar(
      input sel,
      input en,
      input we,
      input addr,
      input wdata,
      input cmp_sel,
      input cmp_valid,
      input expected
  );

endinterface
