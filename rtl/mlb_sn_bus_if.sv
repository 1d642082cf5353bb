// ============================================================================
// mlb_sn_bus_if.sv : packet bus words into the link
// ============================================================================

interface mlb_sn_bus_if #(
  parameter int unsigned BUS_WIDTH = 16
);

  logic                 valid;
  logic                 sop;
  logic                 mark;
  logic [BUS_WIDTH-1:0] data;

  modport source(output valid, output sop, output mark, output data);

  modport sink(input valid, input sop, input mark, input data);

endinterface
