// ============================================================================
// mlb_wbr.sv : wrapper boundary register and functional path
// ============================================================================

module mlb_wbr
  import mlb_pkg::*;
#(
  parameter int unsigned                    NUM_FUNC_IN  = 32,
  parameter int unsigned                    NUM_FUNC_OUT = 32,
  parameter logic        [ NUM_FUNC_IN-1:0] SAFE_IN      = '0,
  parameter logic        [NUM_FUNC_OUT-1:0] SAFE_OUT     = '0,
  parameter bit                             PAR_PORT_EN  = 1'b1
) (
  input  logic                              wrck,
         mlb_wrap_if.wbr                    wrap,
  input  logic           [   PAR_WIDTH-1:0] wpi,
  output logic           [   PAR_WIDTH-1:0] wpo,
  input  logic           [ NUM_FUNC_IN-1:0] soc_func_in,
  output logic           [ NUM_FUNC_IN-1:0] core_func_in,
  input  logic           [NUM_FUNC_OUT-1:0] core_func_out,
  output logic           [NUM_FUNC_OUT-1:0] soc_func_out
);

  localparam int unsigned NUM_CELLS = NUM_FUNC_IN + NUM_FUNC_OUT;
  localparam int unsigned SEGMENT = NUM_CELLS / PAR_WIDTH;

  if (PAR_PORT_EN && (NUM_CELLS % PAR_WIDTH != 0)) begin : g_bad_segment
    $error("mlb_wbr: NUM_FUNC_IN + NUM_FUNC_OUT must be a multiple of 8");
  end

  // ==========================================================================
  // Shared controls
  // ==========================================================================
  logic par_allowed;
  logic forced;
  logic safe_only;
  logic test_in;
  logic test_out;
  logic pass_in;
  logic pass_out;

  // Without the parallel configuration a parallel instruction leaves the
  // WBR idle and transparent, as a bypass.
  assign par_allowed = PAR_PORT_EN || !wrap.wbr_parallel;

  // functional select, one-hot per direction
  assign forced      = wrap.isolate | wrap.safe;
  assign safe_only   = wrap.safe & ~wrap.isolate;
  assign test_in     = ~forced & wrap.extest_in & par_allowed;
  assign test_out    = ~forced & wrap.extest_out & par_allowed;
  assign pass_in     = ~forced & ~test_in;
  assign pass_out    = ~forced & ~test_out;

  // shift-stage clock
  logic shift_enable;
  logic shift_clk;

  assign shift_enable = (wrap.wbr_shift | wrap.wbr_capture) & par_allowed;

  mlb_clock_gate u_shift_gate (
    .clk_i   (wrck),
    .enable_i(shift_enable),
    .clk_o   (shift_clk)
  );

  // Update strobe. The gate runs on WRCK, not on inverted WRCK, because
  // clock-tree synthesis does not buffer through an inverter. The latches
  // are open in the WRCK high phase after the UpdateWR edge, where the shift
  // stage is stable because capture and shift take precedence over update.
  logic update_enable;
  logic update_open;

  assign update_enable = wrap.wbr_update & par_allowed;

  mlb_clock_gate u_update_gate (
    .clk_i   (wrck),
    .enable_i(update_enable),
    .clk_o   (update_open)
  );

  // ==========================================================================
  // Cell chain
  // ==========================================================================
  logic [NUM_CELLS-1:0] cell_si;
  logic [NUM_CELLS-1:0] cell_so;
  logic [NUM_CELLS-1:0] cell_cfi;
  logic [NUM_CELLS-1:0] cell_cfo;
  logic [NUM_CELLS-1:0] cell_test;
  logic [NUM_CELLS-1:0] cell_pass;
  logic [NUM_CELLS-1:0] cell_forced_value;
  logic [NUM_CELLS-1:0] update_q;

  assign cell_cfi     = {core_func_out, soc_func_in};

  assign core_func_in = cell_cfo[NUM_FUNC_IN-1:0];
  assign soc_func_out = cell_cfo[NUM_CELLS-1:NUM_FUNC_IN];

  for (genvar n = 0; n < NUM_CELLS; n++) begin : g_cell
    logic serial_in;

    // per-direction select
    if (n < NUM_FUNC_IN) begin : g_in
      assign cell_test[n]         = test_in;
      assign cell_pass[n]         = pass_in;
      assign cell_forced_value[n] = (wrap.isolate & wrap.run_bits[n]) | (safe_only & SAFE_IN[n]);
    end else begin : g_out
      assign cell_test[n]         = test_out;
      assign cell_pass[n]         = pass_out;
      assign cell_forced_value[n] = forced & SAFE_OUT[n-NUM_FUNC_IN];
    end

    // serial and parallel heads
    if (n == 0) begin : g_first
      assign serial_in = wrap.wbr_si;
    end else begin : g_next
      assign serial_in = cell_so[n-1];
    end

    if (PAR_PORT_EN && (n % SEGMENT == 0)) begin : g_head
      assign cell_si[n] = wrap.wbr_parallel ? wpi[n/SEGMENT] : serial_in;
    end else begin : g_body
      assign cell_si[n] = serial_in;
    end

    mlb_wbr_cell u_cell (
      .shift_clk   (shift_clk),
      .capture     (wrap.wbr_capture),
      .shift       (wrap.wbr_shift),
      .update_open (update_open),
      .cfi         (cell_cfi[n]),
      .si          (cell_si[n]),
      .test        (cell_test[n]),
      .pass        (cell_pass[n]),
      .forced_value(cell_forced_value[n]),
      .so          (cell_so[n]),
      .update_q    (update_q[n]),
      .cfo         (cell_cfo[n])
    );
  end

  assign wrap.wbr_so = cell_so[NUM_CELLS-1];

  // ==========================================================================
  // Parallel tails
  // ==========================================================================
  if (PAR_PORT_EN) begin : g_par
    for (genvar k = 0; k < PAR_WIDTH; k++) begin : g_tail
      assign wpo[k] = wrap.wbr_parallel & cell_so[(k+1)*SEGMENT-1];
    end
  end else begin : g_no_par
    // WPI unused without the parallel configuration
    logic unused_wpi;
    assign unused_wpi = ^wpi;
    assign wpo        = '0;
  end

endmodule
