// ============================================================================
// mlb_tb_top.sv : top-level harness with controller and testbench core
// ============================================================================

`timescale 1ns / 1ps

module mlb_tb_top
  import mlb_pkg::*;
#(
  parameter int unsigned NUM_CHAINS       = 32,
  parameter int unsigned MAX_CHAIN_LENGTH = 1024,
  parameter int unsigned CHAIN_LENGTH     = 4,
  parameter int unsigned WIDTH            = 16,
  parameter int unsigned NUM_FUNC_IN      = 32,
  parameter int unsigned NUM_FUNC_OUT     = 32,
  parameter bit          PAR_PORT_EN      = 1'b1,
  parameter bit          WINDOW_SIG_EN    = 1'b1,
  parameter bit          EDT_EN           = 1'b1
) (
  // functional clock and reset
  input logic clk,
  input logic rst_n,

  // IEEE 1500 serial port
  input  logic WRCK,
  input  logic WRSTN,
  input  logic SelectWIR,
  input  logic ShiftWR,
  input  logic CaptureWR,
  input  logic UpdateWR,
  input  logic WSI,
  output logic WSO,

  // parallel port
  input  logic [PAR_WIDTH-1:0] WPI,
  output logic [PAR_WIDTH-1:0] WPO,

  // APB4
  input  logic                  PSEL,
  input  logic                  PENABLE,
  input  logic                  PWRITE,
  input  logic [ADDR_WIDTH-1:0] PADDR,
  input  logic [DATA_WIDTH-1:0] PWDATA,
  input  logic [           3:0] PSTRB,
  input  logic [           2:0] PPROT,
  output logic                  PREADY,
  output logic [DATA_WIDTH-1:0] PRDATA,
  output logic                  PSLVERR,
  output logic                  irq,

  // core handshakes
  output logic quiesce_req,
  input  logic quiesce_ack,
  output logic core_reset_req,
  input  logic core_reset_ack,

  // core side, observed only
  output logic                    core_clk,
  output logic                    core_scan_en,
  output logic [  NUM_CHAINS-1:0] core_scan_in,
  output logic [  NUM_CHAINS-1:0] core_scan_out,
  output logic [ NUM_FUNC_IN-1:0] core_func_in,
  output logic [NUM_FUNC_OUT-1:0] core_func_out,

  // SoC side of the boundary register
  input  logic [ NUM_FUNC_IN-1:0] soc_func_in,
  output logic [NUM_FUNC_OUT-1:0] soc_func_out,

  // verdict
  output logic lbist_pass,
  output logic lbist_fail,

  // testbench core controls
  input logic        rst,
  input logic [ 1:0] x_source,
  input logic        fault_enable,
  input logic [ 6:0] fault_chain,
  input logic [10:0] fault_cell,
  input logic        fault_value
);

  // ==========================================================================
  // Safe values
  // ==========================================================================
  // Nonzero safe values let a test tell an isolated output from a
  // transparent one. mlb_env.py holds the same constant.
  localparam logic [255:0] SAFE_PATTERN = {8{32'hC3A5_0F96}};
  localparam logic [NUM_FUNC_IN-1:0] SAFE_IN = ~SAFE_PATTERN[NUM_FUNC_IN-1:0];
  localparam logic [NUM_FUNC_OUT-1:0] SAFE_OUT = SAFE_PATTERN[NUM_FUNC_OUT-1:0];

  // ==========================================================================
  // Checker start
  // ==========================================================================
  // Flops and latches start from random values, so the bound checkers stay
  // off until the clk-domain reset has passed its two-flop synchronizer and
  // been applied. Attempts begun before then are killed, because their past
  // values are random. A run whose rst_n is not low early enough stops.
`ifdef VERILATOR
  localparam int unsigned CHECK_START_EDGES = 4;
  localparam int unsigned RESET_WAIT_EDGES = 32;

  int unsigned clk_edges = 0;
  int unsigned reset_edges = 0;

  initial begin
    $assertkill;
  end

  always @(posedge clk) begin
    if (clk_edges < RESET_WAIT_EDGES) begin
      clk_edges <= clk_edges + 1;
    end
    if (clk_edges == RESET_WAIT_EDGES - 1 && reset_edges == 0) begin
      $fatal(1, "checkers not started, rst_n was not low in the first clk edges");
    end
    if (reset_edges < CHECK_START_EDGES && (reset_edges != 0 || rst_n === 1'b0)) begin
      reset_edges <= reset_edges + 1;
    end
    if (reset_edges == CHECK_START_EDGES - 1) begin
      $assertkill;
      $asserton;
    end
  end
`endif

  // ==========================================================================
  // Controller
  // ==========================================================================
  mlb_top #(
    .NUM_CHAINS      (NUM_CHAINS),
    .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
    .NUM_FUNC_IN     (NUM_FUNC_IN),
    .NUM_FUNC_OUT    (NUM_FUNC_OUT),
    .SAFE_IN         (SAFE_IN),
    .SAFE_OUT        (SAFE_OUT),
    .PAR_PORT_EN     (PAR_PORT_EN),
    .WINDOW_SIG_EN   (WINDOW_SIG_EN),
    .EDT_EN          (EDT_EN)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .WRCK          (WRCK),
    .WRSTN         (WRSTN),
    .SelectWIR     (SelectWIR),
    .ShiftWR       (ShiftWR),
    .CaptureWR     (CaptureWR),
    .UpdateWR      (UpdateWR),
    .WSI           (WSI),
    .WSO           (WSO),
    .WPI           (WPI),
    .WPO           (WPO),
    .PSEL          (PSEL),
    .PENABLE       (PENABLE),
    .PWRITE        (PWRITE),
    .PADDR         (PADDR),
    .PWDATA        (PWDATA),
    .PSTRB         (PSTRB),
    .PPROT         (PPROT),
    .PREADY        (PREADY),
    .PRDATA        (PRDATA),
    .PSLVERR       (PSLVERR),
    .irq           (irq),
    .quiesce_req   (quiesce_req),
    .quiesce_ack   (quiesce_ack),
    .core_reset_req(core_reset_req),
    .core_reset_ack(core_reset_ack),
    .core_clk      (core_clk),
    .core_scan_en  (core_scan_en),
    .core_scan_in  (core_scan_in),
    .core_scan_out (core_scan_out),
    .soc_func_in   (soc_func_in),
    .core_func_in  (core_func_in),
    .core_func_out (core_func_out),
    .soc_func_out  (soc_func_out),
    .lbist_pass    (lbist_pass),
    .lbist_fail    (lbist_fail)
  );

  // ==========================================================================
  // Testbench core
  // ==========================================================================
  mlb_tb_core #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH),
    .WIDTH       (WIDTH),
    .NUM_FUNC_IN (NUM_FUNC_IN),
    .NUM_FUNC_OUT(NUM_FUNC_OUT)
  ) u_core (
    .clk         (core_clk),
    .rst         (rst),
    .scan_en     (core_scan_en),
    .scan_in     (core_scan_in),
    .scan_out    (core_scan_out),
    .func_in     (core_func_in),
    .func_out    (core_func_out),
    .x_source    (x_source),
    .fault_enable(fault_enable),
    .fault_chain (fault_chain),
    .fault_cell  (fault_cell),
    .fault_value (fault_value)
  );

endmodule
