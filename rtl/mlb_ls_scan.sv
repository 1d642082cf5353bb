// ============================================================================
// mlb_ls_scan.sv : scan-in select, state compare, packing and CRC
// ============================================================================

module mlb_ls_scan
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 512
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                [NUM_CHAINS-1:0] main_scan_out,
  input  logic                [NUM_CHAINS-1:0] checker_scan_out,
  output logic                [NUM_CHAINS-1:0] main_scan_in,
  output logic                [NUM_CHAINS-1:0] checker_scan_in,
         mlb_ls_shift_if.scan                  shift,
         mlb_ls_store_if.scan                  store
);

  // verilog_format: off
  localparam int unsigned RATE        = crc_rate(NUM_CHAINS);
  localparam int unsigned CHUNKS      = NUM_CHAINS / RATE;
  localparam int unsigned CHUNK_WIDTH = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned PAD         = pad_bits(NUM_CHAINS, CHAIN_LENGTH);

  localparam logic [CHUNK_WIDTH-1:0] LAST_CHUNK = CHUNK_WIDTH'(CHUNKS - 1);
  // verilog_format: on

  logic                   capture_late;
  logic                   advance;
  logic [ NUM_CHAINS-1:0] feed;
  logic [ NUM_CHAINS-1:0] checker_slice;
  logic                   slice_clk;
  logic [CHUNK_WIDTH-1:0] tick;
  logic                   live;
  logic [       RATE-1:0] chunk;
  logic [STORE_WIDTH-1:0] crc;
  logic                   crc_init;
  logic                   crc_clk;
  logic                   diff;

  if (NUM_CHAINS > 2 * STORE_WIDTH || (NUM_CHAINS & (NUM_CHAINS - 1)) != 0) begin : g_chains_error
    $error("mlb_ls_scan: NUM_CHAINS must be a power of two up to 64");
  end

  // ==========================================================================
  // Frame steps
  // ==========================================================================
  // A checkpoint takes a slice at the end of the capture cycle. A restore
  // reads its word in the capture cycle and takes the slice one cycle later,
  // because the first frame leaves no earlier cycle to read in.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_late <= 1'b0;
    end else begin
      capture_late <= shift.capture;
    end
  end

  assign advance = shift.restore ? capture_late : shift.capture;

  // tick counts the cycles since the last advance and picks the CRC chunk
  always_ff @(posedge clk) begin
    if (!rst_n || shift.start) begin
      tick <= '0;
      live <= 1'b0;
    end else begin
      tick <= advance ? '0 : tick + 1'b1;
      if (advance) begin
        live <= 1'b1;
      end else if (tick == LAST_CHUNK) begin
        live <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Packing and unpacking
  // ==========================================================================
  if (NUM_CHAINS <= STORE_WIDTH) begin : g_pack
    localparam int unsigned WORD_SLICES = STORE_WIDTH / NUM_CHAINS;

    logic [STORE_WIDTH-1:0] buffer;
    logic                   buffer_clk;
    logic                   word_start;
    logic                   word_end;
    logic                   write_pending;

    // slot of the next slice within its word
    if (WORD_SLICES > 1) begin : g_slot
      logic [$clog2(WORD_SLICES)-1:0] slot;

      always_ff @(posedge clk) begin
        if (!rst_n || shift.start) begin
          slot <= '0;
        end else if (advance) begin
          slot <= slot + 1'b1;
        end
      end

      assign word_start = (slot == '0);
      assign word_end   = (slot == '1);
    end else begin : g_whole_word
      assign word_start = 1'b1;
      assign word_end   = 1'b1;
    end

    // New slices enter at the top and move down, so that slice 0 of a word
    // ends in its low bits. A restore loads each word and takes from the
    // bottom. The buffer changes only on an advance, so a gated clock
    // replaces its hold mux.
    mlb_clock_gate u_buffer_gate (
      .clk_i   (clk),
      .enable_i(advance),
      .clk_o   (buffer_clk)
    );

    always_ff @(posedge buffer_clk) begin
      if (shift.restore && word_start) begin
        buffer <= store.rdata;
      end else begin
        buffer <= STORE_WIDTH'({main_scan_out, buffer} >> NUM_CHAINS);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_pending <= 1'b0;
      end else begin
        write_pending <= !shift.restore && advance && (word_end || (PAD > 0 && shift.last));
      end
    end

    // The last word is written right after its last slice. Its slices
    // still sit at the top of the buffer, so they are moved down by the
    // pad, and the pad reaches the store as zeros without being shifted in.
    if (PAD > 0) begin : g_pad
      logic last_word;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          last_word <= 1'b0;
        end else begin
          last_word <= advance && shift.last;
        end
      end

      assign store.wdata = last_word ? (buffer >> PAD) : buffer;
    end else begin : g_no_pad
      assign store.wdata = buffer;
    end

    assign store.write = write_pending;
    assign store.read  = shift.restore && shift.capture && word_start;
    assign feed        = shift.restore ? buffer[NUM_CHAINS-1:0] : buffer[STORE_WIDTH-1-:NUM_CHAINS];
  end else begin : g_split
    // A slice of two words is written in the two cycles after its capture
    // and read in the capture cycle and the one after.
    logic [STORE_WIDTH-1:0] low_word;
    logic [STORE_WIDTH-1:0] high_word;
    logic                   capture_later;
    logic                   low_clk;
    logic                   high_clk;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        capture_later <= 1'b0;
      end else begin
        capture_later <= capture_late;
      end
    end

    // gated word loads
    mlb_clock_gate u_low_gate (
      .clk_i   (clk),
      .enable_i(advance),
      .clk_o   (low_clk)
    );

    mlb_clock_gate u_high_gate (
      .clk_i   (clk),
      .enable_i(shift.restore ? capture_later : shift.capture),
      .clk_o   (high_clk)
    );

    always_ff @(posedge low_clk) begin
      low_word <= shift.restore ? store.rdata : main_scan_out[STORE_WIDTH-1:0];
    end

    always_ff @(posedge high_clk) begin
      high_word <= shift.restore ? store.rdata : main_scan_out[NUM_CHAINS-1:STORE_WIDTH];
    end

    assign store.write = !shift.restore && (capture_late || capture_later);
    assign store.read  = shift.restore && (shift.capture || capture_late);
    assign store.wdata = capture_late ? low_word : high_word;
    assign feed        = {high_word, low_word};
  end

  // ==========================================================================
  // Scan-in select
  // ==========================================================================
  mlb_clock_gate u_slice_gate (
    .clk_i   (clk),
    .enable_i(shift.capture),
    .clk_o   (slice_clk)
  );

  always_ff @(posedge slice_clk) begin
    checker_slice <= checker_scan_out;
  end

  assign main_scan_in    = feed;
  assign checker_scan_in = shift.restore ? feed : checker_slice;

  // ==========================================================================
  // State compare
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || shift.start) begin
      diff <= 1'b0;
    end else if (!shift.restore && capture_late && (feed != checker_slice)) begin
      diff <= 1'b1;
    end
  end

  assign shift.state_diff = diff;

  // ==========================================================================
  // CRC
  // ==========================================================================
  function automatic logic [STORE_WIDTH-1:0] crc_step(logic [STORE_WIDTH-1:0] value,
                                                      logic [RATE-1:0] bits);
    for (int bit_index = 0; bit_index < RATE; bit_index++) begin
      value = (value[0] ^ bits[bit_index]) ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  if (CHUNKS > 1) begin : g_chunk
    assign chunk = feed[tick*RATE+:RATE];
  end else begin : g_one_chunk
    assign chunk = feed;
  end

  // The CRC holds outside its chunks through a gated clock. The gate is
  // open in reset and at the start for the preset.
  assign crc_init = !rst_n || shift.start;

  mlb_clock_gate u_crc_gate (
    .clk_i   (clk),
    .enable_i(live || crc_init),
    .clk_o   (crc_clk)
  );

  always_ff @(posedge crc_clk) begin
    crc <= crc_init ? CRC_INIT : crc_step(crc, chunk);
  end

  assign store.crc    = crc;
  assign shift.crc_ok = (crc == store.stored_crc);

endmodule
