// ============================================================================
// mlb_seq_tb.sv : sequencer and clock controller unit harness
// ============================================================================

module mlb_seq_tb
  import mlb_pkg::*;
#(
  parameter int unsigned MAX_CHAIN_LENGTH = 1024,
  parameter bit          WINDOW_SIG_EN    = 1'b1,
  parameter bit          EDT_EN           = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // register file stand-in
  input  logic [  SHIFT_COUNT_WIDTH-1:0] chain_length,
  input  logic [ WINDOW_COUNT_WIDTH-1:0] window_count,
  input  logic [PATTERN_COUNT_WIDTH-1:0] window_patterns,
  input  logic [       SETTLE_WIDTH-1:0] settle,
  input  logic                           reload,
  input  logic                           mode,
  input  logic [         MISR_WIDTH-1:0] expected,
  input  logic                           cmd_start,
  input  logic                           cmd_abort,
  input  logic                           cmd_arm,
  input  logic                           ring_push,
  input  logic                           ring_pop,
  input  logic [         MISR_WIDTH-1:0] ring_wdata,
  input  logic                           quiesce_ack,
  input  logic                           core_reset_ack,
  output logic                           idle,
  output logic                           armed,
  output logic                           set_held,
  output logic                           done_event,
  output logic                           reload_event,
  output logic [  STATUS_CODE_WIDTH-1:0] code,
  output logic                           pass,
  output logic                           fail,
  output logic [    NUM_WINDOWS_MAX-1:0] fail_map,
  output logic [ WINDOW_INDEX_WIDTH-1:0] first_fail,
  output logic [         MISR_WIDTH-1:0] ring_head,
  output logic                           extest_sync,

  // datapath stand-in
  input  logic                  seed_zero,
  input  logic [MISR_WIDTH-1:0] misr,
  output logic                  prpg_load,
  output logic                  prpg_step,
  output logic                  edt_mode,
  output logic                  misr_clear,
  output logic                  misr_sample,
  output logic                  mask_load,

  // production-scan stand-in
  input  logic edt_aligned,
  output logic edt_active,
  output logic edt_shift_tick,

  // wrapper
  input  logic extest_in,
  output logic isolate,

  // core side
  output logic quiesce_req,
  output logic core_reset_req,
  output logic core_clk,
  output logic core_scan_en,
  output logic lbist_pass,
  output logic lbist_fail
);

  mlb_reg_if reg_if ();
  mlb_dp_if dp_if ();
  mlb_occ_if occ_if ();
  mlb_edt_if edt_if ();
  mlb_wrap_if wrap_if ();

  // ==========================================================================
  // Register file side
  // ==========================================================================
  assign reg_if.chain_length    = chain_length;
  assign reg_if.window_count    = window_count;
  assign reg_if.window_patterns = window_patterns;
  assign reg_if.settle          = settle;
  assign reg_if.reload          = reload;
  assign reg_if.mode            = mode;
  assign reg_if.expected        = expected;
  assign reg_if.start           = cmd_start;
  assign reg_if.abort           = cmd_abort;
  assign reg_if.arm             = cmd_arm;
  assign reg_if.ring_push       = ring_push;
  assign reg_if.ring_pop        = ring_pop;
  assign reg_if.ring_wdata      = ring_wdata;
  assign reg_if.quiesce_ack     = quiesce_ack;
  assign reg_if.core_reset_ack  = core_reset_ack;

  assign idle                   = reg_if.idle;
  assign armed                  = reg_if.armed;
  assign set_held               = reg_if.set_held;
  assign done_event             = reg_if.done_event;
  assign reload_event           = reg_if.reload_event;
  assign code                   = reg_if.code;
  assign pass                   = reg_if.pass;
  assign fail                   = reg_if.fail;
  assign fail_map               = reg_if.fail_map;
  assign first_fail             = reg_if.first_fail;
  assign ring_head              = reg_if.ring_head;
  assign extest_sync            = reg_if.extest_in;

  // ==========================================================================
  // Datapath side
  // ==========================================================================
  assign dp_if.seed             = '0;
  assign dp_if.weight           = '0;
  assign dp_if.mask_next        = '0;
  assign dp_if.lines            = '0;
  assign dp_if.seed_zero        = seed_zero;
  assign dp_if.misr             = misr;

  assign prpg_load              = dp_if.prpg_load;
  assign prpg_step              = dp_if.prpg_step;
  assign edt_mode               = dp_if.edt_mode;
  assign misr_clear             = dp_if.misr_clear;
  assign misr_sample            = dp_if.misr_sample;
  assign mask_load              = dp_if.mask_load;

  // ==========================================================================
  // Production scan and wrapper
  // ==========================================================================
  assign edt_if.aligned         = edt_aligned;
  assign edt_if.inject          = '0;
  assign edt_active             = edt_if.active;
  assign edt_shift_tick         = edt_if.shift_tick;

  assign wrap_if.extest_in      = extest_in;
  assign wrap_if.extest_out     = 1'b0;
  assign wrap_if.safe           = 1'b0;
  assign wrap_if.wbr_select     = 1'b0;
  assign wrap_if.wbr_parallel   = 1'b0;
  assign wrap_if.wbr_shift      = 1'b0;
  assign wrap_if.wbr_capture    = 1'b0;
  assign wrap_if.wbr_update     = 1'b0;
  assign wrap_if.wbr_si         = 1'b0;
  assign wrap_if.wbr_so         = 1'b0;
  assign wrap_if.run_bits       = '0;
  assign isolate                = wrap_if.isolate;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  mlb_seq #(
    .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
    .WINDOW_SIG_EN   (WINDOW_SIG_EN),
    .EDT_EN          (EDT_EN)
  ) u_seq (
    .clk           (clk),
    .rst_n         (rst_n),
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
    .rst_n       (rst_n),
    .occ         (occ_if),
    .regs        (reg_if),
    .wrap        (wrap_if),
    .core_clk    (core_clk),
    .core_scan_en(core_scan_en)
  );

endmodule
