// ============================================================================
// mlb_ls_scan_chk.sv : shift count, store access and scan-in assertions
// ============================================================================

module mlb_ls_scan_chk
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 512
) (
  input logic clk,
  input logic rst_n,

  // sequencer and clock control
  input logic start,
  input logic restore,
  input logic capture,
  input logic pulse,
  input logic last,
  input logic done,

  // store
  input logic                   write,
  input logic                   read,
  input logic [STORE_WIDTH-1:0] wdata,

  // cores
  input logic [NUM_CHAINS-1:0] main_scan_in,
  input logic [NUM_CHAINS-1:0] checker_scan_in
);

  // verilog_format: off
  localparam int unsigned WORDS        = bank_words(NUM_CHAINS, CHAIN_LENGTH);
  localparam int unsigned SHIFT_COUNT_WIDTH  = $clog2(CHAIN_LENGTH + 1) + 1;
  localparam int unsigned ACCESS_WIDTH = $clog2(WORDS + 1) + 1;
  // verilog_format: on

  // ==========================================================================
  // Arming
  // ==========================================================================
  // The checker arms after three reset edges in a row, from declared zeros.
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
  // Counts since start
  // ==========================================================================
  // Counts saturate, so a runaway shift cannot wrap back to a legal count.
  logic                         running;
  logic [SHIFT_COUNT_WIDTH-1:0] captures;
  logic [SHIFT_COUNT_WIDTH-1:0] pulses;
  logic [     ACCESS_WIDTH-1:0] accesses;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      captures <= '0;
      pulses   <= '0;
      accesses <= '0;
    end else if (start) begin
      running  <= 1'b1;
      captures <= '0;
      pulses   <= '0;
      accesses <= '0;
    end else begin
      if (done) begin
        running <= 1'b0;
      end
      if (capture && captures != '1) begin
        captures <= captures + 1'b1;
      end
      if (pulse && pulses != '1) begin
        pulses <= pulses + 1'b1;
      end
      if ((write || read) && accesses != '1) begin
        accesses <= accesses + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Shift count
  // ==========================================================================
  shift_count_at_done :
  assert property (@(posedge clk) disable iff (!checking)
    done && running |-> captures == SHIFT_COUNT_WIDTH'(CHAIN_LENGTH) &&
      pulses == SHIFT_COUNT_WIDTH'(CHAIN_LENGTH));

  last_frame_only :
  assert property (@(posedge clk) disable iff (!checking)
    capture && running |-> last == (captures == SHIFT_COUNT_WIDTH'(CHAIN_LENGTH - 1)));

  // ==========================================================================
  // Store accesses
  // ==========================================================================
  one_access_per_cycle :
  assert property (@(posedge clk) disable iff (!checking) !(write && read));

  writes_only_in_checkpoint :
  assert property (@(posedge clk) disable iff (!checking) write |-> !restore);

  reads_only_in_restore :
  assert property (@(posedge clk) disable iff (!checking) read |-> restore);

  every_word_before_done :
  assert property (@(posedge clk) disable iff (!checking)
    done && running |-> accesses == ACCESS_WIDTH'(WORDS) && !write && !read);

  no_access_outside_shift :
  assert property (@(posedge clk) disable iff (!checking) !running |-> !write && !read);

  // ==========================================================================
  // Scan-in
  // ==========================================================================
  // Scan-in keeps its value for one cycle after the pulse edge, to give the
  // delayed core clocks their hold margin.
  scan_in_held_after_pulse :
  assert property (@(posedge clk) disable iff (!checking) pulse |=> $stable(
      main_scan_in
  ) && $stable(
      checker_scan_in
  ));

  restore_drives_both_cores :
  assert property (@(posedge clk) disable iff (!checking)
    pulse && restore |-> main_scan_in == checker_scan_in);

  // ==========================================================================
  // Pad of the last word
  // ==========================================================================
  // the pad is the top PAD bits of the last word
  logic [STORE_WIDTH-1:0] pad_mask;
  assign pad_mask = ~('1 >> pad_bits(NUM_CHAINS, CHAIN_LENGTH));

  last_word_padded_with_zeros :
  assert property (@(posedge clk) disable iff (!checking)
    write && running && accesses == ACCESS_WIDTH'(WORDS - 1) |-> (wdata & pad_mask) == '0);

endmodule

bind mlb_ls_scan mlb_ls_scan_chk #(
  .NUM_CHAINS  (NUM_CHAINS),
  .CHAIN_LENGTH(CHAIN_LENGTH)
) u_mlb_ls_scan_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .start          (shift.start),
  .restore        (shift.restore),
  .capture        (shift.capture),
  .pulse          (shift.pulse),
  .last           (shift.last),
  .done           (shift.done),
  .write          (store.write),
  .wdata          (store.wdata),
  .read           (store.read),
  .main_scan_in   (main_scan_in),
  .checker_scan_in(checker_scan_in)
);
