// ============================================================================
// mlb_ls_occ_chk.sv : shift pulse and scan enable assertions
// ============================================================================

module mlb_ls_occ_chk
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 512,
  parameter int unsigned SE_SETTLE    = 4
) (
  input logic clk,
  input logic rst_n,

  // run enables and clock gate enables
  input logic run,
  input logic checker_run,
  input logic main_enable,
  input logic checker_enable,

  // shift interface
  input logic start,
  input logic scan_en,
  input logic capture,
  input logic pulse,
  input logic last,
  input logic done
);

  // ==========================================================================
  // Arming
  // ==========================================================================
  // The checker arms after three reset edges in a row, from declared zeros,
  // because simulation may start every flop from a random value.
  logic [1:0] reset_held = '0;
  logic       armed = 1'b0;
  logic       checking;

  always_ff @(posedge clk) begin
    reset_held <= {reset_held[0], !rst_n};
    if (!rst_n && (&reset_held)) begin
      armed <= 1'b1;
    end
  end

  assign checking = rst_n && armed;

  // ==========================================================================
  // Clock gates
  // ==========================================================================
  main_gate_enable :
  assert property (@(posedge clk) disable iff (!checking) main_enable == (run || pulse));

  checker_gate_enable :
  assert property (@(posedge clk) disable iff (!checking) checker_enable == (checker_run || pulse));

  main_gate_open_in_reset :
  assert property (@(posedge clk) armed && !rst_n |=> main_enable);

  if (NUM_CHAINS > 0) begin : g_shift
    localparam int unsigned POST = post_cycles(SE_SETTLE);
    localparam int unsigned AGE_WIDTH = 16;
    localparam int unsigned AFTER_WIDTH = 8;

    localparam logic [AFTER_WIDTH-1:0] AFTER_SATURATED = '1;

    // ========================================================================
    // Helper state
    // ========================================================================
    // scan_age counts the cycles of scan enable so far and pulses the shift
    // pulses among them. after_scan counts the cycles since scan enable fell.
    logic [  AGE_WIDTH-1:0] scan_age;
    logic [  AGE_WIDTH-1:0] pulses;
    logic [AFTER_WIDTH-1:0] after_scan;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        scan_age   <= '0;
        pulses     <= '0;
        after_scan <= AFTER_SATURATED;
      end else if (scan_en) begin
        scan_age   <= scan_age + 1'b1;
        pulses     <= pulses + AGE_WIDTH'(pulse);
        after_scan <= '0;
      end else begin
        scan_age <= '0;
        pulses   <= '0;
        if (after_scan != AFTER_SATURATED) begin
          after_scan <= after_scan + 1'b1;
        end
      end
    end

    // ========================================================================
    // Shift pulses
    // ========================================================================
    pulse_cores_stopped :
    assert property (@(posedge clk) disable iff (!checking) pulse |-> scan_en && !run && !checker_run);

    pulse_schedule :
    assert property (@(posedge clk) disable iff (!checking)
      pulse |-> scan_age == AGE_WIDTH'(SE_SETTLE + 3) + (pulses << 2));

    capture_schedule :
    assert property (@(posedge clk) disable iff (!checking)
      capture |-> scan_en && scan_age == AGE_WIDTH'(SE_SETTLE) + (pulses << 2));

    pulse_count_bounded :
    assert property (@(posedge clk) disable iff (!checking)
      scan_en |-> pulses <= AGE_WIDTH'(CHAIN_LENGTH));

    last_frame :
    assert property (@(posedge clk) disable iff (!checking)
      last |-> scan_en && pulses == AGE_WIDTH'(CHAIN_LENGTH - 1));

    pulse_count_exact :
    assert property (@(posedge clk) disable iff (!checking) !scan_en && $past(
        scan_en
    ) |-> pulses == AGE_WIDTH'(CHAIN_LENGTH) &&
        scan_age == AGE_WIDTH'(SE_SETTLE + FRAME_CYCLES * CHAIN_LENGTH));

    // ========================================================================
    // Scan enable
    // ========================================================================
    scan_enable_started :
    assert property (@(posedge clk) disable iff (!checking) $rose(scan_en) |-> $past(start));

    scan_enable_cores_stopped :
    assert property (@(posedge clk) disable iff (!checking) scan_en |-> !run && !checker_run);

    settle_after_shift :
    assert property (@(posedge clk) disable iff (!checking)
      run || checker_run |-> after_scan >= AFTER_WIDTH'(SE_SETTLE));

    done_after_post :
    assert property (@(posedge clk) disable iff (!checking)
      done |-> !scan_en && after_scan == AFTER_WIDTH'(POST));

    done_follows_shift :
    assert property (@(posedge clk) disable iff (!checking)
      !scan_en && after_scan == AFTER_WIDTH'(POST) |-> done);
  end else begin : g_no_shift
    scan_enable_low :
    assert property (@(posedge clk)
      armed |-> !start && !scan_en && !pulse && !capture && !last && !done);
  end

endmodule

bind mlb_ls_occ mlb_ls_occ_chk #(
  .NUM_CHAINS  (NUM_CHAINS),
  .CHAIN_LENGTH(CHAIN_LENGTH),
  .SE_SETTLE   (SE_SETTLE)
) u_mlb_ls_occ_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .run           (line.run),
  .checker_run   (line.checker_run),
  .main_enable   (main_enable),
  .checker_enable(checker_enable),
  .start         (shift.start),
  .scan_en       (shift.scan_en),
  .capture       (shift.capture),
  .pulse         (shift.pulse),
  .last          (shift.last),
  .done          (shift.done)
);
