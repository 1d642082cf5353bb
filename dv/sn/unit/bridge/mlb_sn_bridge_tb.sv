// ============================================================================
// mlb_sn_bridge_tb.sv : input bridge unit harness
// ============================================================================

module mlb_sn_bridge_tb #(
  parameter int unsigned BUS_WIDTH = 16
) (
  input  logic                 sn_in_clk,
  input  logic                 sn_in_rst_n,
  input  logic                 sn_in_valid,
  input  logic                 sn_in_sop,
  input  logic [BUS_WIDTH-1:0] sn_in_data,
  input  logic                 clk,
  input  logic                 rst_n,
  output logic                 bus_valid,
  output logic                 bus_sop,
  output logic                 bus_mark,
  output logic [BUS_WIDTH-1:0] bus_data
);

  mlb_sn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) bus_if ();

  mlb_sn_bridge #(
    .BUS_WIDTH(BUS_WIDTH)
  ) u_bridge (
    .sn_in_clk  (sn_in_clk),
    .sn_in_rst_n(sn_in_rst_n),
    .sn_in_valid(sn_in_valid),
    .sn_in_sop  (sn_in_sop),
    .sn_in_data (sn_in_data),
    .clk        (clk),
    .rst_n      (rst_n),
    .bus        (bus_if.source)
  );

  assign bus_valid = bus_if.valid;
  assign bus_sop   = bus_if.sop;
  assign bus_mark  = bus_if.mark;
  assign bus_data  = bus_if.data;

endmodule
