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
  // One operation per cycle on the memory named by sel. cmp_valid and the
  // expected word reach the collars in the cycle after the read data
  // register of the memory named by cmp_sel has loaded.
  //
  // A background word has one value on its even bits and one on its odd
  // bits, so the write data and the expected word travel as those two bits
  // (bit 0 for the even positions) and each position takes its own.
  logic [MEM_INDEX_WIDTH-1:0] sel;
  logic                       en;
  logic                       we;
  logic [     ADDR_WIDTH-1:0] addr;
  logic [                1:0] write_pattern;
  logic                       cmp_valid;
  logic [                1:0] expected_pattern;

  logic [MEM_INDEX_WIDTH-1:0] cmp_sel;

  // The engine moves to the next memory only after the last compare, so the
  // memory under compare is always the memory under test.
  assign cmp_sel = sel;

  // --------------------------------------------------------------------------
  // Read data, from each mlb_mbist_collar
  // --------------------------------------------------------------------------
  // The read data register of every collar. The engine compares the one
  // named by cmp_sel in the cycle of cmp_valid. Each collar drives its own
  // entry through a port.
  logic [DATA_WIDTH-1:0] read_data[NUM_MEMS];

  modport seq(
      output sel,
      output en,
      output we,
      output addr,
      output write_pattern,
      output cmp_valid,
      output expected_pattern,
      input cmp_sel,
      input read_data
  );

  modport collar(
      input sel,
      input en,
      input we,
      input addr,
      input write_pattern,
      input cmp_sel,
      input cmp_valid
  );

endinterface
