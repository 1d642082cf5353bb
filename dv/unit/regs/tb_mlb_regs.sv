// ============================================================================
// tb_mlb_regs.sv : flat-port harness for the register file
// ============================================================================

module tb_mlb_regs
  import mlb_pkg::*;
#(
  parameter int unsigned NUM_CHAINS       = 32,
  parameter int unsigned MAX_CHAIN_LENGTH = 1024,
  parameter bit          PAR_PORT_EN      = 1'b1,
  parameter bit          WINDOW_SIG_EN    = 1'b1,
  parameter bit          EDT_EN           = 1'b1
) (
  input logic clk,
  input logic rst_n,
  // requester clock, driven and used by the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  input logic wrck,
  /* verilator lint_on UNUSEDSIGNAL */

  // APB4
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [ADDR_WIDTH-1:0] paddr,
  input  logic [DATA_WIDTH-1:0] pwdata,
  input  logic [           3:0] pstrb,
  input  logic [           2:0] pprot,
  output logic                  pready,
  output logic [DATA_WIDTH-1:0] prdata,
  output logic                  pslverr,
  output logic                  irq,

  // core acknowledges
  input  logic quiesce_ack,
  input  logic core_reset_ack,
  output logic quiesce_ack_sync,
  output logic core_reset_ack_sync,

  // sequencer side
  output logic [  SHIFT_COUNT_WIDTH-1:0] chain_length,
  output logic [ WINDOW_COUNT_WIDTH-1:0] window_count,
  output logic [PATTERN_COUNT_WIDTH-1:0] window_patterns,
  output logic [       SETTLE_WIDTH-1:0] settle,
  output logic                           reload,
  output logic                           mode,
  output logic [         MISR_WIDTH-1:0] expected,
  output logic                           cmd_start,
  output logic                           cmd_abort,
  output logic                           cmd_arm,
  output logic                           ring_push,
  output logic                           ring_pop,
  output logic [         MISR_WIDTH-1:0] ring_wdata,
  input  logic                           extest_in,
  input  logic                           idle,
  input  logic                           armed,
  input  logic                           set_held,
  input  logic                           done_event,
  input  logic                           reload_event,
  input  logic [  STATUS_CODE_WIDTH-1:0] code,
  input  logic                           pass,
  input  logic                           fail,
  input  logic [    NUM_WINDOWS_MAX-1:0] fail_map,
  input  logic [ WINDOW_INDEX_WIDTH-1:0] first_fail,
  input  logic [         MISR_WIDTH-1:0] ring_head,

  // datapath side
  output logic [  LFSR_WIDTH-1:0] seed,
  output logic [WEIGHT_WIDTH-1:0] weight,
  output logic [  NUM_CHAINS-1:0] mask_next,
  input  logic [  MISR_WIDTH-1:0] misr,

  // register-access requester
  input  logic                       req,
  input  logic                       req_write,
  input  logic [WORD_ADDR_WIDTH-1:0] req_addr,
  input  logic [     DATA_WIDTH-1:0] req_wdata,
  output logic                       ack,
  output logic [     DATA_WIDTH-1:0] ack_rdata,
  output logic                       ack_error,

  // wrapper modes
  input logic safe
);

  mlb_reg_if reg_if ();
  mlb_dp_if #(.NUM_CHAINS(NUM_CHAINS)) dp_if ();
  mlb_racc_if racc_if ();
  mlb_wrap_if wrap_if ();

  // ==========================================================================
  // Sequencer side
  // ==========================================================================
  assign chain_length        = reg_if.chain_length;
  assign window_count        = reg_if.window_count;
  assign window_patterns     = reg_if.window_patterns;
  assign settle              = reg_if.settle;
  assign reload              = reg_if.reload;
  assign mode                = reg_if.mode;
  assign expected            = reg_if.expected;
  assign cmd_start           = reg_if.start;
  assign cmd_abort           = reg_if.abort;
  assign cmd_arm             = reg_if.arm;
  assign ring_push           = reg_if.ring_push;
  assign ring_pop            = reg_if.ring_pop;
  assign ring_wdata          = reg_if.ring_wdata;
  assign quiesce_ack_sync    = reg_if.quiesce_ack;
  assign core_reset_ack_sync = reg_if.core_reset_ack;

  assign reg_if.extest_in    = extest_in;
  assign reg_if.idle         = idle;
  assign reg_if.armed        = armed;
  assign reg_if.set_held     = set_held;
  assign reg_if.done_event   = done_event;
  assign reg_if.reload_event = reload_event;
  assign reg_if.code         = code;
  assign reg_if.pass         = pass;
  assign reg_if.fail         = fail;
  assign reg_if.fail_map     = fail_map;
  assign reg_if.first_fail   = first_fail;
  assign reg_if.ring_head    = ring_head;

  // ==========================================================================
  // Datapath side
  // ==========================================================================
  assign seed                = dp_if.seed;
  assign weight              = dp_if.weight;
  assign mask_next           = dp_if.mask_next;
  assign dp_if.misr          = misr;

  // ==========================================================================
  // Register access and wrapper
  // ==========================================================================
  assign racc_if.req         = req;
  assign racc_if.write       = req_write;
  assign racc_if.addr        = req_addr;
  assign racc_if.wdata       = req_wdata;
  assign ack                 = racc_if.ack;
  assign ack_rdata           = racc_if.rdata;
  assign ack_error           = racc_if.error;

  assign wrap_if.safe        = safe;
  assign wrap_if.extest_in   = 1'b0;

  mlb_regs #(
    .NUM_CHAINS      (NUM_CHAINS),
    .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
    .PAR_PORT_EN     (PAR_PORT_EN),
    .WINDOW_SIG_EN   (WINDOW_SIG_EN),
    .EDT_EN          (EDT_EN)
  ) u_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .pready        (pready),
    .prdata        (prdata),
    .pslverr       (pslverr),
    .irq           (irq),
    .quiesce_ack   (quiesce_ack),
    .core_reset_ack(core_reset_ack),
    .regs          (reg_if),
    .dp            (dp_if),
    .racc          (racc_if),
    .wrap          (wrap_if)
  );

endmodule
