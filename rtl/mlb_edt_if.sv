// ============================================================================
// mlb_edt_if.sv : production-scan session controls
// ============================================================================

interface mlb_edt_if;

  import mlb_pkg::*;

  logic                    active;
  logic                    shift_tick;
  logic [EDT_CHANNELS-1:0] inject;
  logic                    aligned;

  modport seq(output active, output shift_tick, input aligned);

  modport edt(input active, input shift_tick, output inject, output aligned);

  modport prpg(input inject);

endinterface
