// ============================================================================
// mlb_ls_line_if.sv : core controls and the checker's delay line
// ============================================================================

interface mlb_ls_line_if;

  // Main core controls, registered in the sequencer. run is the main core's
  // run enable, core_rst_n its reset and quiesce_req its quiesce request.
  logic run;
  logic core_rst_n;
  logic quiesce_req;

  // The same DELAY cycles later, at the end of the stagger's line.
  // pair_stopped is high when run is low in this cycle and in the DELAY
  // cycles before, so neither core's run enable is high.
  logic checker_run;
  logic checker_rst_n;
  logic checker_quiesce_req;
  logic pair_stopped;

  modport seq(
      output run,
      output core_rst_n,
      output quiesce_req,
      input checker_run,
      input checker_rst_n,
      input pair_stopped
  );

  modport stagger(
      input run,
      input core_rst_n,
      input quiesce_req,
      output checker_run,
      output checker_rst_n,
      output checker_quiesce_req,
      output pair_stopped
  );

  modport occ(input run, input checker_run);

endinterface
