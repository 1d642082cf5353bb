// ============================================================================
// mlb_reg_if.sv : register file to run sequencer
// ============================================================================

interface mlb_reg_if;

  import mlb_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration, from mlb_regs
  // --------------------------------------------------------------------------
  logic [  SHIFT_COUNT_WIDTH-1:0] chain_length;
  logic [ WINDOW_COUNT_WIDTH-1:0] window_count;
  logic [PATTERN_COUNT_WIDTH-1:0] window_patterns;
  logic [       SETTLE_WIDTH-1:0] settle;
  logic                           reload;
  logic                           mode;
  logic [         MISR_WIDTH-1:0] expected;

  // --------------------------------------------------------------------------
  // Accepted commands and ring accesses, one-cycle strobes from mlb_regs
  // --------------------------------------------------------------------------
  logic                           start;
  logic                           abort;
  logic                           arm;
  logic                           ring_push;
  logic                           ring_pop;
  logic [         MISR_WIDTH-1:0] ring_wdata;

  // --------------------------------------------------------------------------
  // Synchronized inputs
  // --------------------------------------------------------------------------
  logic                           quiesce_ack;
  logic                           core_reset_ack;
  logic                           extest_in;

  // --------------------------------------------------------------------------
  // Run state, from mlb_seq
  // --------------------------------------------------------------------------
  logic                           idle;
  logic                           armed;
  logic                           set_held;
  logic                           done_event;
  logic                           reload_event;
  logic [  STATUS_CODE_WIDTH-1:0] code;
  logic                           pass;
  logic                           fail;
  logic [    NUM_WINDOWS_MAX-1:0] fail_map;
  logic [ WINDOW_INDEX_WIDTH-1:0] first_fail;
  logic [         MISR_WIDTH-1:0] ring_head;

  modport regs(
      output chain_length,
      output window_count,
      output window_patterns,
      output settle,
      output reload,
      output mode,
      output expected,
      output start,
      output abort,
      output arm,
      output ring_push,
      output ring_pop,
      output ring_wdata,
      output quiesce_ack,
      output core_reset_ack,
      input extest_in,
      input idle,
      input armed,
      input set_held,
      input done_event,
      input reload_event,
      input code,
      input pass,
      input fail,
      input fail_map,
      input first_fail,
      input ring_head
  );

  modport seq(
      input chain_length,
      input window_count,
      input window_patterns,
      input settle,
      input reload,
      input mode,
      input expected,
      input start,
      input abort,
      input arm,
      input ring_push,
      input ring_pop,
      input ring_wdata,
      input quiesce_ack,
      input core_reset_ack,
      output idle,
      output armed,
      output set_held,
      output done_event,
      output reload_event,
      output code,
      output pass,
      output fail,
      output fail_map,
      output first_fail,
      output ring_head
  );

  modport occ(input settle, output extest_in);

endinterface
