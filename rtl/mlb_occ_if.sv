// ============================================================================
// mlb_occ_if.sv : run sequencer to clock controller
// ============================================================================

interface mlb_occ_if;

  // --------------------------------------------------------------------------
  // Requests, from mlb_seq
  // --------------------------------------------------------------------------
  logic run;
  logic active;
  logic load;
  logic last_shift;
  logic capture;

  // --------------------------------------------------------------------------
  // Cadence, from mlb_occ
  // --------------------------------------------------------------------------
  logic ready;
  logic free;
  logic sample;
  logic step;

  modport seq(
      output run,
      output active,
      output load,
      output last_shift,
      output capture,
      input ready,
      input free,
      input sample,
      input step
  );

  modport occ(
      input run,
      input active,
      input load,
      input last_shift,
      input capture,
      output ready,
      output free,
      output sample,
      output step
  );

endinterface
