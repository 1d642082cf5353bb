// ============================================================================
// mlb_mbist_if.sv : register file to March engine
// ============================================================================

interface mlb_mbist_if #(
  parameter int unsigned NUM_MEMS   = 2,
  parameter int unsigned ADDR_WIDTH = 10,
  parameter int unsigned DATA_WIDTH = 32
);

  import mlb_sn_pkg::*;

  localparam int unsigned MEM_SLOTS = (NUM_MEMS > 0) ? NUM_MEMS : 1;

  // --------------------------------------------------------------------------
  // Run control and march, from mlb_sn_regs
  // --------------------------------------------------------------------------
  // start is a pulse once the entry handshake has ended, abort a pulse with
  // the committed command. The settings hold for the whole run.
  logic                                      start;
  logic                                      abort;
  logic [                     MEM_SLOTS-1:0] select;
  logic [                               1:0] background;
  logic                                      repair_en;
  logic [    NUM_ELEMENTS*ELEMENT_WIDTH-1:0] march;

  // --------------------------------------------------------------------------
  // Results, from mlb_mbist_seq
  // --------------------------------------------------------------------------
  // done is a pulse when the last pass has drained or the abort has taken
  // effect. The records clear with start.
  logic                                      done;
  logic [        MEM_SLOTS*RESULT_WIDTH-1:0] result;
  logic                                      first_valid;
  logic [               MEM_INDEX_WIDTH-1:0] first_mem;
  logic [                    ADDR_WIDTH-1:0] first_addr;
  logic [                    DATA_WIDTH-1:0] first_bits;
  logic [MEM_SLOTS*MEM_FAIL_COUNT_WIDTH-1:0] fail_count;

  modport regs(
      output start,
      output abort,
      output select,
      output background,
      output repair_en,
      output march,
      input done,
      input result,
      input first_valid,
      input first_mem,
      input first_addr,
      input first_bits,
      input fail_count
  );

  modport seq(
      input start,
      input abort,
      input select,
      input background,
      input repair_en,
      input march,
      output done,
      output result,
      output first_valid,
      output first_mem,
      output first_addr,
      output first_bits,
      output fail_count
  );

endinterface
