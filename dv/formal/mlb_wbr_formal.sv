// ============================================================================
// mlb_wbr_formal.sv : wrapper transparency proof harness
// ============================================================================

module mlb_wbr_formal
  import mlb_pkg::*;
#(
  parameter int unsigned                    NUM_FUNC_IN  = 8,
  parameter int unsigned                    NUM_FUNC_OUT = 8,
  parameter logic        [ NUM_FUNC_IN-1:0] SAFE_IN      = 8'hA5,
  parameter logic        [NUM_FUNC_OUT-1:0] SAFE_OUT     = 8'h3C,
  parameter bit                             PAR_PORT_EN  = 1'b1
) (
  input logic                    wrck,
  input logic                    wrstn,
  input logic                    select_wir,
  input logic                    shift_wr,
  input logic                    capture_wr,
  input logic                    update_wr,
  input logic                    wsi,
  input logic                    racc_ack,
  input logic [  DATA_WIDTH-1:0] racc_rdata,
  input logic                    racc_error,
  input logic                    isolate,
  input logic [ NUM_FUNC_IN-1:0] run_bits,
  input logic [   PAR_WIDTH-1:0] wpi,
  input logic [ NUM_FUNC_IN-1:0] soc_func_in,
  input logic [NUM_FUNC_OUT-1:0] core_func_out
);

  localparam int unsigned NUM_CELLS = NUM_FUNC_IN + NUM_FUNC_OUT;
  localparam int unsigned STEP_WIDTH = 32;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_wrap_if #(.NUM_FUNC_IN(NUM_FUNC_IN)) wrap_if ();
  mlb_racc_if racc_if ();

  logic                    wso;
  logic [   PAR_WIDTH-1:0] wpo;
  logic [ NUM_FUNC_IN-1:0] core_func_in;
  logic [NUM_FUNC_OUT-1:0] soc_func_out;

  assign wrap_if.isolate  = isolate;
  assign wrap_if.run_bits = run_bits;
  assign racc_if.ack      = racc_ack;
  assign racc_if.rdata    = racc_rdata;
  assign racc_if.error    = racc_error;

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

  // ==========================================================================
  // Instruction model
  // ==========================================================================
  logic [WIR_WIDTH-1:0] wir_shift;
  logic [WIR_WIDTH-1:0] active;
  logic                 wir_update;
  logic                 wbr_update;
  logic                 update_armed;
  logic                 update_window;

  assign wir_update = select_wir && update_wr && !shift_wr && !capture_wr;
  assign wbr_update = !select_wir && update_wr && !shift_wr && !capture_wr;

  always_ff @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir_shift <= WIR_BYPASS;
    end else if (select_wir && capture_wr) begin
      wir_shift <= WIR_CAPTURE_VALUE;
    end else if (select_wir && shift_wr) begin
      wir_shift <= {wsi, wir_shift[WIR_WIDTH-1:1]};
    end
  end

  always_ff @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      active <= WIR_BYPASS;
    end else if (wir_update) begin
      active <= wir_shift;
    end
  end

  // update stage may load only in the high phase after an update edge
  always_ff @(posedge wrck) begin
    update_armed <= wrstn && wbr_update;
  end

  assign update_window = update_armed && wrck;

  // covers count an instruction as clean once it was shifted in after a
  // reset or capture
  logic wir_clean = 1'b0;
  logic active_clean;

  always_ff @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir_clean <= 1'b1;
    end else if (select_wir && capture_wr) begin
      wir_clean <= 1'b1;
    end
  end

  always_ff @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      active_clean <= 1'b1;
    end else if (wir_update) begin
      active_clean <= wir_clean;
    end
  end

  logic inward;
  logic outward;
  logic test_mode;

  // parallel opcodes decode as bypass without the parallel port
  assign inward    = (active == WIR_EXTEST_IN) || (PAR_PORT_EN && active == WIR_EXTEST_IN_PAR);
  assign outward   = (active == WIR_EXTEST_OUT) || (PAR_PORT_EN && active == WIR_EXTEST_OUT_PAR);
  assign test_mode = inward || outward || (active == WIR_ISOLATE_BYPASS);

  // ==========================================================================
  // Previous formal step
  // ==========================================================================
  logic [  STEP_WIDTH-1:0] step_now;
  logic [  STEP_WIDTH-1:0] step_past;

  logic                    started;
  logic                    wrck_q;
  logic                    wrstn_q;
  logic                    isolate_q;
  logic                    inward_q;
  logic                    outward_q;
  logic [ NUM_FUNC_IN-1:0] core_func_in_q;
  logic [NUM_FUNC_OUT-1:0] soc_func_out_q;

  assign step_now = STEP_WIDTH'({
    core_func_in, soc_func_out, outward, inward, isolate, wrstn, wrck, 1'b1
  });
  assign {core_func_in_q, soc_func_out_q, outward_q, inward_q, isolate_q, wrstn_q, wrck_q, started} =
      step_past[NUM_CELLS+5:0];

  mlb_step_formal u_step (
    .value     (step_now),
    .value_past(step_past)
  );

  logic steady;

  assign steady = started && wrstn && wrstn_q && !isolate && !isolate_q;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // WRSTN is low at power-up, and the model's WIR starts from the design's
  always_comb begin
    if (!started) begin
      assume (!wrstn);
      assume (wir_shift == u_wsp.wir);
    end
  end

  // ==========================================================================
  // Transparency
  // ==========================================================================
  logic transparent;

  assign transparent = (core_func_in == soc_func_in) && (soc_func_out == core_func_out);

  always_comb begin
    if (!wrstn && !isolate) begin
      transparent_in_reset : assert (transparent);
    end
    if (!test_mode && !isolate) begin
      transparent_default : assert (transparent);
    end
    if (active == WIR_PRELOAD && !isolate) begin
      transparent_preload : assert (transparent);
    end
    if (active == WIR_REG_ACCESS && !isolate) begin
      transparent_reg_access : assert (transparent);
    end
  end

  // ==========================================================================
  // Update stage under EXTEST
  // ==========================================================================
  always_comb begin
    if (steady && inward && inward_q && !update_window) begin
      update_holds_inward : assert (core_func_in == core_func_in_q);
    end
    if (steady && outward && outward_q && !update_window) begin
      update_holds_outward : assert (soc_func_out == soc_func_out_q);
    end
  end

  // ==========================================================================
  // Outward EXTEST isolation of core_func_out
  // ==========================================================================
  always_comb begin
    if (outward && !isolate) begin
      outward_from_update : assert (soc_func_out == u_wbr.update_q[NUM_CELLS-1:NUM_FUNC_IN]);
    end
    if (steady && outward && outward_q && wrck == wrck_q) begin
      outward_blocks_core : assert (soc_func_out == soc_func_out_q);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (steady && active_clean) begin
      cover_inward_update : cover (inward && inward_q && core_func_in != core_func_in_q);
      cover_outward_update : cover (outward && outward_q && soc_func_out != soc_func_out_q);
      cover_preload : cover (active == WIR_PRELOAD && wrck && !wrck_q);
      cover_reg_access : cover (active == WIR_REG_ACCESS && core_func_out != soc_func_out_q);
    end
  end

endmodule
