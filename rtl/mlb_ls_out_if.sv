// ============================================================================
// mlb_ls_out_if.sv : main core outputs after the output line
// ============================================================================

interface mlb_ls_out_if #(
  parameter int unsigned NUM_OUTPUTS = 64
);

  // main_out and main_quiesce_ack of DELAY cycles before
  logic [NUM_OUTPUTS-1:0] main_out;
  logic                   main_ack;

  modport stagger(output main_out, output main_ack);

  modport cmp(input main_out, input main_ack);

endinterface
