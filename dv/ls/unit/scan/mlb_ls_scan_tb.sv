// ============================================================================
// mlb_ls_scan_tb.sv : scan unit, checkpoint store and RAM harness
// ============================================================================

module mlb_ls_scan_tb
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 512
) (
  input logic clk,
  input logic rst_n,

  // sequencer and clock control stand-ins
  input logic start,
  input logic restore,
  input logic commit,
  input logic capture,
  input logic pulse,
  input logic last,
  input logic done,

  // cores
  input  logic [NUM_CHAINS-1:0] main_scan_out,
  input  logic [NUM_CHAINS-1:0] checker_scan_out,
  output logic [NUM_CHAINS-1:0] main_scan_in,
  output logic [NUM_CHAINS-1:0] checker_scan_in,

  // results
  output logic                   state_diff,
  output logic                   crc_ok,
  output logic                   bank_valid,
  output logic                   bank_current,
  output logic                   store_write,
  output logic                   store_read,
  output logic [STORE_WIDTH-1:0] store_wdata,
  output logic [STORE_WIDTH-1:0] store_crc,
  output logic [STORE_WIDTH-1:0] stored_crc
);

  mlb_ls_shift_if shift_if ();
  mlb_ls_store_if store_if ();

  // Random initial values can make Verilator see a clk edge at time zero,
  // before the test drives rst_n. The units are held in reset there.
  logic started = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign unit_rst_n       = rst_n && started;

  // ==========================================================================
  // Stand-in drive
  // ==========================================================================
  assign shift_if.start   = start;
  assign shift_if.restore = restore;
  assign shift_if.commit  = commit;
  assign shift_if.scan_en = 1'b0;
  assign shift_if.capture = capture;
  assign shift_if.pulse   = pulse;
  assign shift_if.last    = last;
  assign shift_if.done    = done;

  // ==========================================================================
  // Units
  // ==========================================================================
  mlb_ls_scan #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH)
  ) u_scan (
    .clk             (clk),
    .rst_n           (unit_rst_n),
    .main_scan_out   (main_scan_out),
    .checker_scan_out(checker_scan_out),
    .main_scan_in    (main_scan_in),
    .checker_scan_in (checker_scan_in),
    .shift           (shift_if.scan),
    .store           (store_if.scan)
  );

  mlb_ls_store #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH)
  ) u_store (
    .clk  (clk),
    .rst_n(unit_rst_n),
    .shift(shift_if.store),
    .store(store_if.store)
  );

  // ==========================================================================
  // Observation
  // ==========================================================================
  assign state_diff   = shift_if.state_diff;
  assign crc_ok       = shift_if.crc_ok;
  assign bank_valid   = shift_if.bank_valid;
  assign bank_current = shift_if.bank_current;
  assign store_write  = store_if.write;
  assign store_read   = store_if.read;
  assign store_wdata  = store_if.wdata;
  assign store_crc    = store_if.crc;
  assign stored_crc   = store_if.stored_crc;

endmodule
