// ============================================================================
// mlb_ls_occ.sv : core clock gates and shift pulse engine
// ============================================================================

module mlb_ls_occ
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 512,
  parameter int unsigned SE_SETTLE    = 4
) (
  input  logic               clk,
  input  logic               rst_n,
         mlb_ls_line_if.occ  line,
         mlb_ls_shift_if.occ shift,
  output logic               main_clk,
  output logic               checker_clk
);

  logic main_enable;
  logic checker_enable;

  // ==========================================================================
  // Shift engine
  // ==========================================================================
  if (NUM_CHAINS > 0) begin : g_engine
    localparam int unsigned POST = post_cycles(SE_SETTLE);
    localparam int unsigned SHIFT_CYCLES = FRAME_CYCLES * CHAIN_LENGTH;
    localparam int unsigned SPAN_SHIFT = (SHIFT_CYCLES > POST + 1) ? SHIFT_CYCLES : POST + 1;
    localparam int unsigned SPAN = (SPAN_SHIFT > SE_SETTLE) ? SPAN_SHIFT : SE_SETTLE;
    localparam int unsigned TICK_WIDTH = $clog2(SPAN);
    localparam int unsigned PHASE_WIDTH = $clog2(FRAME_CYCLES);

    localparam logic [TICK_WIDTH-1:0] SETTLE_LOAD = TICK_WIDTH'(SE_SETTLE - 1);
    localparam logic [TICK_WIDTH-1:0] SHIFT_LOAD = TICK_WIDTH'(SHIFT_CYCLES - 1);
    localparam logic [TICK_WIDTH-1:0] POST_LOAD = TICK_WIDTH'(POST);

    localparam logic [PHASE_WIDTH-1:0] PHASE_CAPTURE = PHASE_WIDTH'(FRAME_CYCLES - 1);
    localparam logic [PHASE_WIDTH-1:0] PHASE_PULSE = '0;

    // Scan enable is taken straight from the high bit of the code, so it
    // leaves the unit glitch-free on its way to both cores.
    typedef enum logic [1:0] {
      ENGINE_IDLE   = 2'b00,
      ENGINE_POST   = 2'b01,
      ENGINE_SETTLE = 2'b10,
      ENGINE_SHIFT  = 2'b11
    } engine_state_e;

    engine_state_e                  state;
    engine_state_e                  state_next;
    logic          [TICK_WIDTH-1:0] tick;
    logic          [TICK_WIDTH-1:0] tick_next;
    logic                           tick_zero;
    logic                           shifting;

    // tick counts down to zero in every step, and four shift cycles make
    // one frame, so its low bits are the position in the frame
    assign tick_zero = (tick == '0);

    always_comb begin
      state_next = state;
      tick_next  = tick - 1'b1;

      unique case (state)
        ENGINE_IDLE: begin
          tick_next = SETTLE_LOAD;
          if (shift.start) begin
            state_next = ENGINE_SETTLE;
          end
        end

        ENGINE_SETTLE: begin
          if (tick_zero) begin
            state_next = ENGINE_SHIFT;
            tick_next  = SHIFT_LOAD;
          end
        end

        ENGINE_SHIFT: begin
          if (tick_zero) begin
            state_next = ENGINE_POST;
            tick_next  = POST_LOAD;
          end
        end

        ENGINE_POST: begin
          if (tick_zero) begin
            state_next = ENGINE_IDLE;
            tick_next  = SETTLE_LOAD;
          end
        end

        default: begin
          state_next = ENGINE_IDLE;
          tick_next  = SETTLE_LOAD;
        end
      endcase
    end

    // IDLE loads tick before every step, so only the state is reset
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state <= ENGINE_IDLE;
      end else begin
        state <= state_next;
      end
      tick <= tick_next;
    end

    assign shifting      = (state == ENGINE_SHIFT);
    assign shift.scan_en = state[1];
    assign shift.capture = shifting && (tick[PHASE_WIDTH-1:0] == PHASE_CAPTURE);
    assign shift.pulse   = shifting && (tick[PHASE_WIDTH-1:0] == PHASE_PULSE);
    assign shift.last    = shifting && (tick[TICK_WIDTH-1:PHASE_WIDTH] == '0);
    assign shift.done    = (state == ENGINE_POST) && tick_zero;
  end else begin : g_no_engine
    logic unused_inputs;

    assign unused_inputs = shift.start ^ rst_n;
    assign shift.scan_en = 1'b0;
    assign shift.capture = 1'b0;
    assign shift.pulse   = 1'b0;
    assign shift.last    = 1'b0;
    assign shift.done    = 1'b0;
  end

  // ==========================================================================
  // Core clock gates
  // ==========================================================================
  assign main_enable    = line.run || shift.pulse;
  assign checker_enable = line.checker_run || shift.pulse;

  mlb_clock_gate u_main_gate (
    .clk_i   (clk),
    .enable_i(main_enable),
    .clk_o   (main_clk)
  );

  mlb_clock_gate u_checker_gate (
    .clk_i   (clk),
    .enable_i(checker_enable),
    .clk_o   (checker_clk)
  );

endmodule
