// ============================================================================
// mlb_ls_top.sv : lockstep and rollback subsystem top level
// ============================================================================

module mlb_ls_top
  import mlb_ls_pkg::*;
#(
  parameter int unsigned                   NUM_INPUTS     = 64,
  parameter int unsigned                   NUM_OUTPUTS    = 64,
  parameter logic        [NUM_OUTPUTS-1:0] SAFE_OUT       = '0,
  parameter int unsigned                   DELAY          = 2,
  parameter int unsigned                   COMPARE_GROUPS = 8,
  parameter int unsigned                   NUM_CHAINS     = 8,
  parameter int unsigned                   CHAIN_LENGTH   = 512,
  parameter int unsigned                   SE_SETTLE      = 4,

  // scan port width, one bit without chains
  localparam int unsigned SCAN_PORTS = (NUM_CHAINS > 0) ? NUM_CHAINS : 1
) (
  // clock and reset
  input logic clk,
  input logic rst_n,

  // APB4
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [ADDR_WIDTH-1:0] paddr,
  input  logic [DATA_WIDTH-1:0] pwdata,
  input  logic [STRB_WIDTH-1:0] pstrb,
  input  logic [           2:0] pprot,
  output logic [DATA_WIDTH-1:0] prdata,
  output logic                  pready,
  output logic                  pslverr,
  output logic                  irq,

  // SoC side
  input  logic [ NUM_INPUTS-1:0] soc_in,
  output logic [NUM_OUTPUTS-1:0] soc_out,
  output logic                   recovery_req,
  input  logic                   recovery_ack,
  output logic                   fault_event,
  output logic                   alarm_p,
  output logic                   alarm_n,

  // main core
  output logic                   main_clk,
  output logic                   main_rst_n,
  output logic [ NUM_INPUTS-1:0] main_in,
  input  logic [NUM_OUTPUTS-1:0] main_out,
  output logic                   main_quiesce_req,
  input  logic                   main_quiesce_ack,
  output logic                   main_scan_en,
  output logic [ SCAN_PORTS-1:0] main_scan_in,
  input  logic [ SCAN_PORTS-1:0] main_scan_out,

  // checker core
  output logic                   checker_clk,
  output logic                   checker_rst_n,
  output logic [ NUM_INPUTS-1:0] checker_in,
  input  logic [NUM_OUTPUTS-1:0] checker_out,
  output logic                   checker_quiesce_req,
  input  logic                   checker_quiesce_ack,
  output logic                   checker_scan_en,
  output logic [ SCAN_PORTS-1:0] checker_scan_in,
  input  logic [ SCAN_PORTS-1:0] checker_scan_out
);

  logic rst_sync_n;

  mlb_ls_line_if line_if ();
  mlb_ls_out_if #(.NUM_OUTPUTS(NUM_OUTPUTS)) out_if ();
  mlb_ls_cmp_if #(.COMPARE_GROUPS(COMPARE_GROUPS)) cmp_if ();
  mlb_ls_shift_if shift_if ();
  mlb_ls_reg_if reg_if ();

  // ==========================================================================
  // Reset
  // ==========================================================================
  mlb_reset_sync u_reset_sync (
    .clk    (clk),
    .rst_n_i(rst_n),
    .rst_n_o(rst_sync_n)
  );

  // ==========================================================================
  // Core-side wiring
  // ==========================================================================
  assign main_in             = soc_in;
  assign main_rst_n          = line_if.core_rst_n;
  assign main_quiesce_req    = line_if.quiesce_req;
  assign checker_rst_n       = line_if.checker_rst_n;
  assign checker_quiesce_req = line_if.checker_quiesce_req;
  assign main_scan_en        = shift_if.scan_en;
  assign checker_scan_en     = shift_if.scan_en;

  // ==========================================================================
  // Stagger and compare
  // ==========================================================================
  mlb_ls_stagger #(
    .NUM_INPUTS (NUM_INPUTS),
    .NUM_OUTPUTS(NUM_OUTPUTS),
    .DELAY      (DELAY)
  ) u_stagger (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .soc_in          (soc_in),
    .main_out        (main_out),
    .main_quiesce_ack(main_quiesce_ack),
    .checker_in      (checker_in),
    .line            (line_if.stagger),
    .outs            (out_if.stagger)
  );

  mlb_ls_cmp #(
    .NUM_OUTPUTS   (NUM_OUTPUTS),
    .COMPARE_GROUPS(COMPARE_GROUPS),
    .SAFE_OUT      (SAFE_OUT)
  ) u_cmp (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .main_out           (main_out),
    .checker_out        (checker_out),
    .checker_quiesce_ack(checker_quiesce_ack),
    .soc_out            (soc_out),
    .outs               (out_if.cmp),
    .cmp                (cmp_if.cmp)
  );

  // ==========================================================================
  // Clock control and sequencer
  // ==========================================================================
  mlb_ls_occ #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH),
    .SE_SETTLE   (SE_SETTLE)
  ) u_occ (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .line       (line_if.occ),
    .shift      (shift_if.occ),
    .main_clk   (main_clk),
    .checker_clk(checker_clk)
  );

  mlb_ls_seq #(
    .DELAY     (DELAY),
    .NUM_CHAINS(NUM_CHAINS)
  ) u_seq (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .main_quiesce_ack(main_quiesce_ack),
    .recovery_ack    (recovery_ack),
    .recovery_req    (recovery_req),
    .fault_event     (fault_event),
    .alarm_p         (alarm_p),
    .alarm_n         (alarm_n),
    .line            (line_if.seq),
    .cmp             (cmp_if.seq),
    .shift           (shift_if.seq),
    .regs            (reg_if.seq)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  mlb_ls_regs #(
    .DELAY         (DELAY),
    .COMPARE_GROUPS(COMPARE_GROUPS),
    .NUM_CHAINS    (NUM_CHAINS),
    .CHAIN_LENGTH  (CHAIN_LENGTH),
    .SE_SETTLE     (SE_SETTLE)
  ) u_regs (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .irq    (irq),
    .regs   (reg_if.regs),
    .cmp    (cmp_if.regs),
    .shift  (shift_if.regs)
  );

  // ==========================================================================
  // Scan path and checkpoint store
  // ==========================================================================
  if (NUM_CHAINS > 0) begin : g_scan
    mlb_ls_store_if store_if ();

    mlb_ls_scan #(
      .NUM_CHAINS  (NUM_CHAINS),
      .CHAIN_LENGTH(CHAIN_LENGTH)
    ) u_scan (
      .clk             (clk),
      .rst_n           (rst_sync_n),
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
      .rst_n(rst_sync_n),
      .shift(shift_if.store),
      .store(store_if.store)
    );
  end else begin : g_no_scan
    logic unused_scan_out;

    // the scan-out ports have no load without chains
    assign unused_scan_out       = ^{main_scan_out, checker_scan_out};

    assign main_scan_in          = '0;
    assign checker_scan_in       = '0;
    assign shift_if.state_diff   = 1'b0;
    assign shift_if.crc_ok       = 1'b0;
    assign shift_if.bank_valid   = 1'b0;
    assign shift_if.bank_current = 1'b0;
  end

endmodule
