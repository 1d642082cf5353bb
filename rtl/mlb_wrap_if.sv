// ============================================================================
// mlb_wrap_if.sv : wrapper modes, WBR controls and isolation
// ============================================================================

interface mlb_wrap_if #(
  parameter int unsigned NUM_FUNC_IN = 32
);

  // --------------------------------------------------------------------------
  // WRCK domain, from mlb_wsp
  // --------------------------------------------------------------------------
  logic                   extest_in;
  logic                   extest_out;
  logic                   safe;
  logic                   wbr_select;
  logic                   wbr_parallel;
  logic                   wbr_shift;
  logic                   wbr_capture;
  logic                   wbr_update;
  logic                   wbr_si;

  // WRCK domain, from mlb_wbr
  logic                   wbr_so;

  // --------------------------------------------------------------------------
  // clk domain
  // --------------------------------------------------------------------------
  logic                   isolate;
  logic [NUM_FUNC_IN-1:0] run_bits;

  modport wsp(
      output extest_in,
      output extest_out,
      output safe,
      output wbr_select,
      output wbr_parallel,
      output wbr_shift,
      output wbr_capture,
      output wbr_update,
      output wbr_si,
      input wbr_so
  );

  modport wbr(
      input extest_in,
      input extest_out,
      input safe,
      input wbr_select,
      input wbr_parallel,
      input wbr_shift,
      input wbr_capture,
      input wbr_update,
      input wbr_si,
      output wbr_so,
      input isolate,
      input run_bits
  );

  modport seq(output isolate);

  modport prpg(output run_bits);

  // asynchronous readers, each behind its own mlb_sync
  modport mon(input extest_in, input safe);

endinterface
