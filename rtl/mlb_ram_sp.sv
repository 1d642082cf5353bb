// ============================================================================
// mlb_ram_sp.sv : one-port RAM, behavioural model
// ============================================================================

module mlb_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk,
  input  logic                  ce,
  input  logic                  we,
  input  logic [ADDR_WIDTH-1:0] addr,
  input  logic [     WIDTH-1:0] wdata,
  output logic [     WIDTH-1:0] rdata
);

  // Tests write single bits of the array through VPI to model a corrupted
  // cell, so the array stays public and writable under Verilator.
  logic [WIDTH-1:0] memory[DEPTH]  /* verilator public_flat_rw */;

  // A write leaves rdata unchanged. Callers use rdata only in the cycle
  // after a read, as with the macro.
  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        memory[addr] <= wdata;
      end else begin
        rdata <= memory[addr];
      end
    end
  end

endmodule
