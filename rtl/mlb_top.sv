// ============================================================================
// mlb_top.sv : Montbretia-LBIST controller, flat-port top level
// ============================================================================

module mlb_top
  import mlb_pkg::*;
#(
  parameter int unsigned                    NUM_CHAINS       = 32,
  parameter int unsigned                    MAX_CHAIN_LENGTH = 1024,
  parameter int unsigned                    NUM_FUNC_IN      = 32,
  parameter int unsigned                    NUM_FUNC_OUT     = 32,
  parameter logic        [ NUM_FUNC_IN-1:0] SAFE_IN          = '0,
  parameter logic        [NUM_FUNC_OUT-1:0] SAFE_OUT         = '0,
  parameter bit                             PAR_PORT_EN      = 1'b1,
  parameter bit                             WINDOW_SIG_EN    = 1'b1,
  parameter bit                             EDT_EN           = 1'b1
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

  // core scan
  output logic                  core_clk,
  output logic                  core_scan_en,
  output logic [NUM_CHAINS-1:0] core_scan_in,
  input  logic [NUM_CHAINS-1:0] core_scan_out,

  // functional I/O through the boundary register
  input  logic [ NUM_FUNC_IN-1:0] soc_func_in,
  output logic [ NUM_FUNC_IN-1:0] core_func_in,
  input  logic [NUM_FUNC_OUT-1:0] core_func_out,
  output logic [NUM_FUNC_OUT-1:0] soc_func_out,

  // verdict
  output logic lbist_pass,
  output logic lbist_fail
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_sync_n;

  mlb_reset_sync u_reset_sync (
    .clk    (clk),
    .rst_n_i(rst_n),
    .rst_n_o(rst_sync_n)
  );

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================
  mlb_wrap_if #(.NUM_FUNC_IN(NUM_FUNC_IN)) wrap_if ();
  mlb_racc_if racc_if ();
  mlb_dp_if #(.NUM_CHAINS(NUM_CHAINS)) dp_if ();
  mlb_edt_if edt_if ();
  mlb_reg_if reg_if ();
  mlb_occ_if occ_if ();

  logic [PAR_WIDTH-1:0] wbr_wpo;

  // ==========================================================================
  // WRCK domain
  // ==========================================================================
  mlb_wsp #(
    .PAR_PORT_EN(PAR_PORT_EN)
  ) u_wsp (
    .wrck      (WRCK),
    .wrstn     (WRSTN),
    .select_wir(SelectWIR),
    .shift_wr  (ShiftWR),
    .capture_wr(CaptureWR),
    .update_wr (UpdateWR),
    .wsi       (WSI),
    .wso       (WSO),
    .wrap      (wrap_if),
    .racc      (racc_if)
  );

  mlb_wbr #(
    .NUM_FUNC_IN (NUM_FUNC_IN),
    .NUM_FUNC_OUT(NUM_FUNC_OUT),
    .SAFE_IN     (SAFE_IN),
    .SAFE_OUT    (SAFE_OUT),
    .PAR_PORT_EN (PAR_PORT_EN)
  ) u_wbr (
    .wrck         (WRCK),
    .wrap         (wrap_if),
    .wpi          (WPI),
    .wpo          (wbr_wpo),
    .soc_func_in  (soc_func_in),
    .core_func_in (core_func_in),
    .core_func_out(core_func_out),
    .soc_func_out (soc_func_out)
  );

  // ==========================================================================
  // clk domain
  // ==========================================================================
  mlb_regs #(
    .NUM_CHAINS      (NUM_CHAINS),
    .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
    .PAR_PORT_EN     (PAR_PORT_EN),
    .WINDOW_SIG_EN   (WINDOW_SIG_EN),
    .EDT_EN          (EDT_EN)
  ) u_regs (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .psel          (PSEL),
    .penable       (PENABLE),
    .pwrite        (PWRITE),
    .paddr         (PADDR),
    .pwdata        (PWDATA),
    .pstrb         (PSTRB),
    .pprot         (PPROT),
    .pready        (PREADY),
    .prdata        (PRDATA),
    .pslverr       (PSLVERR),
    .irq           (irq),
    .quiesce_ack   (quiesce_ack),
    .core_reset_ack(core_reset_ack),
    .regs          (reg_if),
    .dp            (dp_if),
    .racc          (racc_if),
    .wrap          (wrap_if)
  );

  mlb_seq #(
    .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
    .WINDOW_SIG_EN   (WINDOW_SIG_EN),
    .EDT_EN          (EDT_EN)
  ) u_seq (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .regs          (reg_if),
    .dp            (dp_if),
    .occ           (occ_if),
    .edt           (edt_if),
    .wrap          (wrap_if),
    .quiesce_req   (quiesce_req),
    .core_reset_req(core_reset_req),
    .lbist_pass    (lbist_pass),
    .lbist_fail    (lbist_fail)
  );

  mlb_occ u_occ (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .occ         (occ_if),
    .regs        (reg_if),
    .wrap        (wrap_if),
    .core_clk    (core_clk),
    .core_scan_en(core_scan_en)
  );

  mlb_prpg #(
    .NUM_CHAINS (NUM_CHAINS),
    .NUM_FUNC_IN(NUM_FUNC_IN)
  ) u_prpg (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .dp     (dp_if),
    .edt    (edt_if),
    .wrap   (wrap_if),
    .scan_in(core_scan_in)
  );

  mlb_cmp #(
    .NUM_CHAINS(NUM_CHAINS)
  ) u_cmp (
    .clk     (clk),
    .rst_n   (rst_sync_n),
    .dp      (dp_if),
    .scan_out(core_scan_out)
  );

  // ==========================================================================
  // Production-scan decompressor
  // ==========================================================================
  if (EDT_EN) begin : g_edt
    logic [PAR_WIDTH-1:0] edt_wpo;

    mlb_edt u_edt (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .edt  (edt_if),
      .dp   (dp_if),
      .wpi  (WPI),
      .wpo  (edt_wpo)
    );

    assign WPO = edt_if.active ? edt_wpo : wbr_wpo;
  end else begin : g_no_edt
    // session controls and compactor lines have no reader without mlb_edt
    /* verilator lint_off UNUSEDSIGNAL */
    logic edt_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign edt_unused     = ^{edt_if.active, edt_if.shift_tick, dp_if.lines};
    assign edt_if.inject  = '0;
    assign edt_if.aligned = 1'b0;
    assign WPO            = wbr_wpo;
  end

endmodule
