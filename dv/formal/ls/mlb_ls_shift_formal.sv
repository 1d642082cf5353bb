// ============================================================================
// mlb_ls_shift_formal.sv : shift pulse and store word count harness
// ============================================================================

module mlb_ls_shift_formal
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 2,
  parameter int unsigned SE_SETTLE    = 4
) (
  input logic clk,
  input logic rst_n_in,

  // sequencer, constrained below
  input logic start_in,
  input logic restore_in,

  // cores, free
  input logic [NUM_CHAINS-1:0] main_scan_out_in,
  input logic [NUM_CHAINS-1:0] checker_scan_out_in,

  // watched stream bit, free but fixed
  input logic [15:0] watch_index_in
);

  // ==========================================================================
  // Registered stimulus
  // ==========================================================================
  // The proof runs with multiclock on, because the units clock some flops
  // through clock gates. Every free input is taken at the rising clk edge,
  // so that it moves as a flop output would.
  logic                  rst_n;
  logic                  start;
  logic                  restore;
  logic [NUM_CHAINS-1:0] main_scan_out;
  logic [NUM_CHAINS-1:0] checker_scan_out;
  logic [          15:0] watch_index;

  always_ff @(posedge clk) begin
    rst_n            <= rst_n_in;
    start            <= start_in;
    restore          <= restore_in;
    main_scan_out    <= main_scan_out_in;
    checker_scan_out <= checker_scan_out_in;
    watch_index      <= watch_index_in;
  end

  // ==========================================================================
  // Expected figures
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned STREAM_BITS = CHAIN_LENGTH * NUM_CHAINS;
  localparam int unsigned WORDS       = (STREAM_BITS + 31) / 32;
  localparam int unsigned PAD         = WORDS * 32 - STREAM_BITS;
  localparam int unsigned POST        = (SE_SETTLE > 2) ? SE_SETTLE : 2;

  localparam int unsigned SCAN_END    = SE_SETTLE + 4 * CHAIN_LENGTH;
  localparam int unsigned DONE_AT     = SCAN_END + POST + 1;
  localparam int unsigned SINCE_WIDTH = $clog2(DONE_AT + 2);
  localparam int unsigned COUNT_WIDTH = $clog2(CHAIN_LENGTH + 2);
  localparam int unsigned WORD_WIDTH  = $clog2(WORDS + 2);
  // verilog_format: on

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_ls_line_if line_if ();
  mlb_ls_shift_if shift_if ();
  mlb_ls_store_if store_if ();

  logic                  main_clk;
  logic                  checker_clk;
  logic [NUM_CHAINS-1:0] main_scan_in;
  logic [NUM_CHAINS-1:0] checker_scan_in;

  // Both cores stopped, as in every shifting state. A checkpoint commits
  // when the streams were equal, as the sequencer does.
  assign line_if.run         = 1'b0;
  assign line_if.checker_run = 1'b0;
  assign shift_if.start      = start;
  assign shift_if.restore    = restore;
  assign shift_if.commit     = shift_if.done && !restore && !shift_if.state_diff;

  mlb_ls_occ #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH),
    .SE_SETTLE   (SE_SETTLE)
  ) u_occ (
    .clk        (clk),
    .rst_n      (rst_n),
    .line       (line_if.occ),
    .shift      (shift_if.occ),
    .main_clk   (main_clk),
    .checker_clk(checker_clk)
  );

  mlb_ls_scan #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH)
  ) u_scan (
    .clk             (clk),
    .rst_n           (rst_n),
    .main_scan_out   (main_scan_out),
    .checker_scan_out(checker_scan_out),
    .main_scan_in    (main_scan_in),
    .checker_scan_in (checker_scan_in),
    .shift           (shift_if.scan),
    .store           (store_if.scan)
  );

  mlb_ls_store #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH)
  ) u_store (
    .clk  (clk),
    .rst_n(rst_n),
    .shift(shift_if.store),
    .store(store_if.store)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // A reset comes first. The sequencer starts one run at a time, after the
  // previous one is done, and holds restore from the start cycle to done.
  logic                   started = 1'b0;
  logic                   reset_seen = 1'b0;
  logic                   active = 1'b0;
  logic                   restore_run;
  logic [           15:0] watch_first;
  logic [SINCE_WIDTH-1:0] since;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    watch_first <= watch_index;
    if (!rst_n) begin
      reset_seen <= 1'b1;
      active     <= 1'b0;
    end else if (start) begin
      active      <= 1'b1;
      restore_run <= restore;
    end else if (shift_if.done) begin
      active <= 1'b0;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (active || !reset_seen) begin
      assume (!start);
    end
    if (active) begin
      assume (restore == restore_run);
    end
    if (started) begin
      assume (watch_index == watch_first);
    end
    assume (watch_index < 16'(STREAM_BITS));
  end

  // ==========================================================================
  // Counts
  // ==========================================================================
  // since is 1 in the first cycle after the start, when scan enable rises.
  logic [COUNT_WIDTH-1:0] pulses;
  logic [ WORD_WIDTH-1:0] writes;
  logic [ WORD_WIDTH-1:0] reads;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      since  <= start ? SINCE_WIDTH'(1) : '0;
      pulses <= '0;
      writes <= '0;
      reads  <= '0;
    end else if (active) begin
      since <= since + 1'b1;
      if (shift_if.pulse) begin
        pulses <= pulses + 1'b1;
      end
      if (store_if.write) begin
        writes <= writes + 1'b1;
      end
      if (store_if.read) begin
        reads <= reads + 1'b1;
      end
    end
  end

  logic expected_scan_en;
  logic expected_pulse;
  logic expected_done;

  assign expected_scan_en = active && since >= 1 && since <= SCAN_END;
  assign expected_pulse = active && since >= SE_SETTLE + 4 && since <= SCAN_END
      && (((since - SE_SETTLE) % 4) == 0);
  assign expected_done = active && since == DONE_AT;

  // ==========================================================================
  // Watched stream bit
  // ==========================================================================
  // Bit watch_index is chain watch_index % NUM_CHAINS at shift
  // watch_index / NUM_CHAINS, sampled three cycles before that pulse, and
  // lands in word watch_index / 32.
  localparam int unsigned WATCH_WIDTH = 16;

  logic                   watch_known;
  logic                   watch_value;
  logic [WATCH_WIDTH-1:0] watch_shift;
  logic [WATCH_WIDTH-1:0] watch_chain;
  logic [WATCH_WIDTH-1:0] watch_word;
  logic [WATCH_WIDTH-1:0] watch_slot;
  logic                   watch_capture;

  assign watch_shift = watch_index / NUM_CHAINS;
  assign watch_chain = watch_index % NUM_CHAINS;
  assign watch_word = watch_index / 32;
  assign watch_slot = watch_index % 32;
  assign watch_capture = active && !restore_run
      && since == SINCE_WIDTH'(SE_SETTLE + 4 * watch_shift + 1);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      watch_known <= 1'b0;
    end else if (watch_capture) begin
      watch_known <= 1'b1;
      watch_value <= main_scan_out[watch_chain];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (reset_seen) begin
      scan_enable_window : assert (shift_if.scan_en == expected_scan_en);

      pulse_schedule : assert (shift_if.pulse == expected_pulse);

      done_cycle : assert (shift_if.done == expected_done);

      no_store_access_idle : assert (active || !(store_if.write || store_if.read));
    end
    if (reset_seen && expected_done) begin
      pulse_count : assert (pulses == COUNT_WIDTH'(CHAIN_LENGTH));

      write_count : assert (writes == WORD_WIDTH'(restore_run ? 0 : WORDS));

      read_count : assert (reads == WORD_WIDTH'(restore_run ? WORDS : 0));
    end
    if (reset_seen && active && !restore_run && store_if.write) begin
      words_in_bank : assert (writes < WORD_WIDTH'(WORDS));

      if (PAD > 0 && writes == WORD_WIDTH'(WORDS - 1)) begin
        pad_written_zero : assert ((store_if.wdata >> (32 - PAD)) == '0);
      end

      if (writes == watch_word[WORD_WIDTH-1:0]) begin
        watched_bit_stored : assert (watch_known && store_if.wdata[watch_slot] == watch_value);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (reset_seen && rst_n) begin
      cover_checkpoint_done : cover (expected_done && !restore_run && shift_if.commit);
      cover_restore_done : cover (expected_done && restore_run);
      cover_state_diff : cover (expected_done && !restore_run && shift_if.state_diff);
    end
  end

endmodule
