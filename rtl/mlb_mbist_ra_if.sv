// ============================================================================
// mlb_mbist_ra_if.sv : March engine, redundancy analysis and repair
// ============================================================================

interface mlb_mbist_ra_if #(
  parameter int unsigned ADDR_WIDTH = 10,
  parameter int unsigned DATA_WIDTH = 32,
  parameter int unsigned SPARE_ROWS = 2,
  parameter int unsigned SPARE_COLS = 2
);

  import mlb_sn_pkg::*;

  localparam int unsigned ROW_SLOTS = (SPARE_ROWS > 0) ? SPARE_ROWS : 1;
  localparam int unsigned COL_SLOTS = (SPARE_COLS > 0) ? SPARE_COLS : 1;

  // --------------------------------------------------------------------------
  // Test pass and fail records, from mlb_mbist_seq
  // --------------------------------------------------------------------------
  // pass_start clears the analysis for memory mem, fail_valid carries one
  // fail record per cycle, pass_end follows the last possible record.
  logic                       pass_start;
  logic                       pass_end;
  logic [MEM_INDEX_WIDTH-1:0] mem;
  logic                       fail_valid;
  logic [     ADDR_WIDTH-1:0] fail_addr;
  logic [     DATA_WIDTH-1:0] fail_bits;

  // --------------------------------------------------------------------------
  // Allocation, from mlb_mbist_bira
  // --------------------------------------------------------------------------
  // done is high from the end of the final allocation until pass_start.
  // Column indices are zero from bit clog2(DATA_WIDTH) up.
  logic                       done;
  logic                       repairable;
  logic [      ROW_SLOTS-1:0] row_enable;
  logic [     ADDR_WIDTH-1:0] row_addr   [ROW_SLOTS];
  logic [      COL_SLOTS-1:0] col_enable;
  logic [BIT_INDEX_WIDTH-1:0] col_index  [COL_SLOTS];

  // --------------------------------------------------------------------------
  // Repair stage updates, from mlb_mbist_seq
  // --------------------------------------------------------------------------
  // One-cycle strobes for memory mem, at most one at a time. clear empties
  // the active stage and load fills it from the allocation, both leaving the
  // staging stage as it is. commit copies the active stage into the staging
  // stage, restore copies the staging stage back into the active stage.
  logic                       clear;
  logic                       load;
  logic                       commit;
  logic                       restore;

  modport seq(
      output pass_start,
      output pass_end,
      output mem,
      output fail_valid,
      output fail_addr,
      output fail_bits,
      input done,
      input repairable,
      output clear,
      output load,
      output commit,
      output restore
  );

  modport bira(
      input pass_start,
      input pass_end,
      input mem,
      input fail_valid,
      input fail_addr,
      input fail_bits,
      output done,
      output repairable,
      output row_enable,
      output row_addr,
      output col_enable,
      output col_index
  );

  modport repair(
      input mem,
      input clear,
      input load,
      input commit,
      input restore,
      input row_enable,
      input row_addr,
      input col_enable,
      input col_index
  );

endinterface
