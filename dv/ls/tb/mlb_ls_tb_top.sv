// ============================================================================
// mlb_ls_tb_top.sv : lockstep subsystem harness with two testbench cores
// ============================================================================

module mlb_ls_tb_top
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
  parameter int unsigned                   CORE_CHAINS    = 8,
  parameter int unsigned                   CORE_LENGTH    = 64,

  localparam int unsigned SCAN_PORTS  = (NUM_CHAINS > 0) ? NUM_CHAINS : 1,
  localparam int unsigned CHAINS      = (NUM_CHAINS > 0) ? NUM_CHAINS : CORE_CHAINS,
  localparam int unsigned LENGTH      = (NUM_CHAINS > 0) ? CHAIN_LENGTH : CORE_LENGTH,
  localparam int unsigned INDEX_WIDTH = 32,
  localparam int unsigned LAG_WIDTH   = 3
) (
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

  // core upsets, output differences and quiesce lags
  input logic                   flip_main,
  input logic                   flip_checker,
  input logic                   glitch_main,
  input logic [INDEX_WIDTH-1:0] flip_index,
  input logic [NUM_OUTPUTS-1:0] flip_checker_out,
  input logic [  LAG_WIDTH-1:0] main_ack_lag,
  input logic [  LAG_WIDTH-1:0] checker_ack_lag
);

  logic                   main_clk;
  logic                   main_rst_n;
  logic [ NUM_INPUTS-1:0] main_in;
  logic [NUM_OUTPUTS-1:0] main_out;
  logic [NUM_OUTPUTS-1:0] main_core_out;
  logic                   main_quiesce_req;
  logic                   main_quiesce_ack;
  logic                   main_scan_en;
  logic [ SCAN_PORTS-1:0] main_scan_in;
  logic [ SCAN_PORTS-1:0] main_scan_out;

  logic                   checker_clk;
  logic                   checker_rst_n;
  logic [ NUM_INPUTS-1:0] checker_in;
  logic [NUM_OUTPUTS-1:0] checker_out;
  logic [NUM_OUTPUTS-1:0] checker_func_out;
  logic                   checker_quiesce_req;
  logic                   checker_quiesce_ack;
  logic                   checker_scan_en;
  logic [ SCAN_PORTS-1:0] checker_scan_in;
  logic [ SCAN_PORTS-1:0] checker_scan_out;

  logic [     CHAINS-1:0] main_chain_in;
  logic [     CHAINS-1:0] main_chain_out;
  logic [     CHAINS-1:0] checker_chain_in;
  logic [     CHAINS-1:0] checker_chain_out;

  // ==========================================================================
  // Subsystem
  // ==========================================================================
  mlb_ls_top #(
    .NUM_INPUTS    (NUM_INPUTS),
    .NUM_OUTPUTS   (NUM_OUTPUTS),
    .SAFE_OUT      (SAFE_OUT),
    .DELAY         (DELAY),
    .COMPARE_GROUPS(COMPARE_GROUPS),
    .NUM_CHAINS    (NUM_CHAINS),
    .CHAIN_LENGTH  (CHAIN_LENGTH),
    .SE_SETTLE     (SE_SETTLE)
  ) u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pprot              (pprot),
    .prdata             (prdata),
    .pready             (pready),
    .pslverr            (pslverr),
    .irq                (irq),
    .soc_in             (soc_in),
    .soc_out            (soc_out),
    .recovery_req       (recovery_req),
    .recovery_ack       (recovery_ack),
    .fault_event        (fault_event),
    .alarm_p            (alarm_p),
    .alarm_n            (alarm_n),
    .main_clk           (main_clk),
    .main_rst_n         (main_rst_n),
    .main_in            (main_in),
    .main_out           (main_out),
    .main_quiesce_req   (main_quiesce_req),
    .main_quiesce_ack   (main_quiesce_ack),
    .main_scan_en       (main_scan_en),
    .main_scan_in       (main_scan_in),
    .main_scan_out      (main_scan_out),
    .checker_clk        (checker_clk),
    .checker_rst_n      (checker_rst_n),
    .checker_in         (checker_in),
    .checker_out        (checker_out),
    .checker_quiesce_req(checker_quiesce_req),
    .checker_quiesce_ack(checker_quiesce_ack),
    .checker_scan_en    (checker_scan_en),
    .checker_scan_in    (checker_scan_in),
    .checker_scan_out   (checker_scan_out)
  );

  // ==========================================================================
  // Scan wiring
  // ==========================================================================
  // Without chains in the subsystem the cores keep their own size, and their
  // scan enables stay connected so that a stray shift would show.
  if (NUM_CHAINS > 0) begin : g_chains
    assign main_chain_in    = main_scan_in;
    assign checker_chain_in = checker_scan_in;
    assign main_scan_out    = main_chain_out;
    assign checker_scan_out = checker_chain_out;
  end else begin : g_no_chains
    logic unused_chains;

    assign main_chain_in    = '0;
    assign checker_chain_in = '0;
    assign main_scan_out    = '0;
    assign checker_scan_out = '0;
    assign unused_chains    = ^{main_scan_in, checker_scan_in, main_chain_out, checker_chain_out};
  end

  // ==========================================================================
  // Cores
  // ==========================================================================
  // flip_checker_out inverts checker outputs at the subsystem's port alone,
  // so the difference lasts only while it is high.
  assign checker_out = checker_func_out ^ flip_checker_out;

  mlb_ls_tb_core #(
    .CHAINS     (CHAINS),
    .LENGTH     (LENGTH),
    .NUM_INPUTS (NUM_INPUTS),
    .NUM_OUTPUTS(NUM_OUTPUTS)
  ) u_main (
    .clk        (main_clk),
    .rst_n      (main_rst_n),
    .scan_en    (main_scan_en),
    .scan_in    (main_chain_in),
    .scan_out   (main_chain_out),
    .func_in    (main_in),
    .func_out   (main_core_out),
    .quiesce_req(main_quiesce_req),
    .quiesce_ack(main_quiesce_ack),
    .ack_lag    (main_ack_lag),
    .flip       (flip_main),
    .flip_index (flip_index)
  );

  mlb_ls_tb_core #(
    .CHAINS     (CHAINS),
    .LENGTH     (LENGTH),
    .NUM_INPUTS (NUM_INPUTS),
    .NUM_OUTPUTS(NUM_OUTPUTS)
  ) u_checker (
    .clk        (checker_clk),
    .rst_n      (checker_rst_n),
    .scan_en    (checker_scan_en),
    .scan_in    (checker_chain_in),
    .scan_out   (checker_chain_out),
    .func_in    (checker_in),
    .func_out   (checker_func_out),
    .quiesce_req(checker_quiesce_req),
    .quiesce_ack(checker_quiesce_ack),
    .ack_lag    (checker_ack_lag),
    .flip       (flip_checker),
    .flip_index (flip_index)
  );

  // A glitch inverts main_out[flip_index] for one cycle without touching the
  // core's state, as a transient on its output logic would.
  always_comb begin
    main_out = main_core_out;
    if (glitch_main && (flip_index < NUM_OUTPUTS)) begin
      main_out[flip_index] = ~main_core_out[flip_index];
    end
  end

endmodule
