// ============================================================================
// mlb_sn_occ_if.sv : scan host to core clock control
// ============================================================================

interface mlb_sn_occ_if;

  // shift is high in the cycle of the last payload word of a taken slice,
  // with capture from the header. reload is high in the cycle at whose end
  // the scan-out register loads the settled chain tails. busy is high from
  // the cycle after shift until the reload cycle.
  logic shift;
  logic capture;
  logic reload;
  logic busy;

  modport scan(output shift, output capture, input reload, input busy);

  modport occ(input shift, input capture, output reload, output busy);

endinterface
