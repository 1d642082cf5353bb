// ============================================================================
// mlb_wsp_tb.sv : flat-port harness for mlb_wsp and mlb_wbr
// ============================================================================

module mlb_wsp_tb
  import mlb_pkg::*;
#(
  parameter int unsigned                    NUM_FUNC_IN  = 12,
  parameter int unsigned                    NUM_FUNC_OUT = 12,
  parameter logic        [ NUM_FUNC_IN-1:0] SAFE_IN      = 12'hA5C,
  parameter logic        [NUM_FUNC_OUT-1:0] SAFE_OUT     = 12'h3C9,
  parameter bit                             PAR_PORT_EN  = 1'b1
) (
  // 1500 serial port
  input  logic                 wrck,
  input  logic                 wrstn,
  input  logic                 select_wir,
  input  logic                 shift_wr,
  input  logic                 capture_wr,
  input  logic                 update_wr,
  input  logic                 wsi,
  output logic                 wso,
  input  logic [PAR_WIDTH-1:0] wpi,
  output logic [PAR_WIDTH-1:0] wpo,

  // functional path
  input  logic [ NUM_FUNC_IN-1:0] soc_func_in,
  output logic [ NUM_FUNC_IN-1:0] core_func_in,
  input  logic [NUM_FUNC_OUT-1:0] core_func_out,
  output logic [NUM_FUNC_OUT-1:0] soc_func_out,

  // clk-domain stimulus
  input logic                   clk,
  input logic                   isolate,
  input logic [NUM_FUNC_IN-1:0] run_bits,

  // register-access crossing
  output logic                       racc_req,
  output logic                       racc_write,
  output logic [WORD_ADDR_WIDTH-1:0] racc_addr,
  output logic [     DATA_WIDTH-1:0] racc_wdata,
  input  logic                       racc_ack,
  input  logic [     DATA_WIDTH-1:0] racc_rdata,
  input  logic                       racc_error,

  // observed mode
  output logic extest_in,
  output logic extest_out,
  output logic safe,
  output logic wbr_select,
  output logic wbr_parallel
);

  mlb_wrap_if #(.NUM_FUNC_IN(NUM_FUNC_IN)) wrap_if ();
  mlb_racc_if racc_if ();

  assign wrap_if.isolate  = isolate;
  assign wrap_if.run_bits = run_bits;

  assign racc_req         = racc_if.req;
  assign racc_write       = racc_if.write;
  assign racc_addr        = racc_if.addr;
  assign racc_wdata       = racc_if.wdata;
  assign racc_if.ack      = racc_ack;
  assign racc_if.rdata    = racc_rdata;
  assign racc_if.error    = racc_error;

  assign extest_in        = wrap_if.extest_in;
  assign extest_out       = wrap_if.extest_out;
  assign safe             = wrap_if.safe;
  assign wbr_select       = wrap_if.wbr_select;
  assign wbr_parallel     = wrap_if.wbr_parallel;

  // clk is only a timing reference for the Python responder
  logic unused_clk;
  assign unused_clk = clk;

  mlb_wsp #(
    .PAR_PORT_EN(PAR_PORT_EN)
  ) u_wsp (
    .wrck      (wrck),
    .wrstn     (wrstn),
    .select_wir(select_wir),
    .shift_wr  (shift_wr),
    .capture_wr(capture_wr),
    .update_wr (update_wr),
    .wsi       (wsi),
    .wso       (wso),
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
    .wrck         (wrck),
    .wrap         (wrap_if),
    .wpi          (wpi),
    .wpo          (wpo),
    .soc_func_in  (soc_func_in),
    .core_func_in (core_func_in),
    .core_func_out(core_func_out),
    .soc_func_out (soc_func_out)
  );

endmodule
