// ============================================================================
// mlb_ls_store_formal.sv : checkpoint store bank protection harness
// ============================================================================

module mlb_ls_store_formal
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 5
) (
  input logic clk,
  input logic rst_n_in,

  // sequencer and scan unit, free
  input logic                   start_in,
  input logic                   restore_in,
  input logic                   commit_in,
  input logic                   write_in,
  input logic                   read_in,
  input logic [STORE_WIDTH-1:0] wdata_in,
  input logic [STORE_WIDTH-1:0] crc_in,

  // watched word of the current bank, free but fixed
  input logic [7:0] watch_word_in
);

  // ==========================================================================
  // Registered stimulus
  // ==========================================================================
  // The proof runs with multiclock on, because the units clock some flops
  // through clock gates. Every free input is taken at the rising clk edge,
  // so that it moves as a flop output would.
  logic                   rst_n;
  logic                   start;
  logic                   restore;
  logic                   commit;
  logic                   write;
  logic                   read;
  logic [STORE_WIDTH-1:0] wdata;
  logic [STORE_WIDTH-1:0] crc;
  logic [            7:0] watch_word;

  always_ff @(posedge clk) begin
    rst_n      <= rst_n_in;
    start      <= start_in;
    restore    <= restore_in;
    commit     <= commit_in;
    write      <= write_in;
    read       <= read_in;
    wdata      <= wdata_in;
    crc        <= crc_in;
    watch_word <= watch_word_in;
  end

  // verilog_format: off
  localparam int unsigned WORDS     = (CHAIN_LENGTH * NUM_CHAINS + 31) / 32;
  localparam int unsigned AW        = (WORDS > 1) ? $clog2(WORDS) : 0;
  localparam int unsigned RAM_WIDTH = AW + 1;
  localparam int unsigned RAM_DEPTH = 2 ** RAM_WIDTH;
  // verilog_format: on

  // ==========================================================================
  // Design under test
  // ==========================================================================
  mlb_ls_shift_if shift_if ();
  mlb_ls_store_if store_if ();

  assign shift_if.start   = start;
  assign shift_if.restore = restore;
  assign shift_if.commit  = commit;
  assign store_if.write   = write;
  assign store_if.read    = read;
  assign store_if.wdata   = wdata;
  assign store_if.crc     = crc;

  mlb_ls_store #(
    .NUM_CHAINS  (NUM_CHAINS),
    .CHAIN_LENGTH(CHAIN_LENGTH)
  ) u_store (
    .clk  (clk),
    .rst_n(rst_n),
    .shift(shift_if.store),
    .store(store_if.store)
  );

  // RAM port as the macro sees it
  logic                 ram_write;
  logic                 ram_read;
  logic [RAM_WIDTH-1:0] ram_addr;
  logic                 ram_bank;
  logic                 current;

  assign ram_write = u_store.u_ram.ce && u_store.u_ram.we;
  assign ram_read  = u_store.u_ram.ce && !u_store.u_ram.we;
  assign ram_addr  = u_store.u_ram.addr;
  assign ram_bank  = ram_addr[RAM_WIDTH-1];
  assign current   = shift_if.bank_current;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // A reset comes first. The scan unit never writes and reads in one cycle.
  logic       started = 1'b0;
  logic       reset_seen = 1'b0;
  logic [7:0] watch_first;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    watch_first <= watch_word;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!(write && read));
    if (started) begin
      assume (watch_word == watch_first);
    end
    assume (watch_word < 8'(2 ** AW));
  end

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // accesses counts the words since the last start. watched holds the
  // current bank's word at watch_word as the RAM model has it.
  localparam int unsigned COUNT_WIDTH = AW + 2;

  logic [COUNT_WIDTH-1:0] accesses;
  logic                   commit_last;
  logic                   reset_last = 1'b0;
  logic                   current_last;
  logic                   valid_last;
  logic [STORE_WIDTH-1:0] crc_last;
  logic [STORE_WIDTH-1:0] watched;
  logic [STORE_WIDTH-1:0] watched_last;
  logic [  RAM_WIDTH-1:0] watch_addr;

  logic                   in_order;

  if (AW > 0) begin : g_words
    assign watch_addr = {current, watch_word[AW-1:0]};
    assign in_order   = (ram_addr[AW-1:0] == accesses[AW-1:0]);
  end else begin : g_one_word
    assign watch_addr = current;
    assign in_order   = 1'b1;
  end

  assign watched = u_store.u_ram.memory[watch_addr];

  always_ff @(posedge clk) begin
    commit_last  <= commit;
    reset_last   <= !rst_n;
    current_last <= current;
    valid_last   <= shift_if.bank_valid;
    crc_last     <= store_if.stored_crc;
    watched_last <= watched;
    if (!rst_n || start) begin
      accesses <= '0;
    end else if (write || read) begin
      accesses <= accesses + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (reset_seen) begin
      current_never_written : assert (!ram_write || ram_bank != current);

      restore_reads_current : assert (!ram_read || ram_bank == current);

      current_bank_kept :
      assert (reset_last || commit_last || current != current_last || watched == watched_last);

      bank_moves_on_commit :
      assert (reset_last || commit_last || (current == current_last
                                            && shift_if.bank_valid == valid_last));

      crc_moves_on_commit : assert (commit_last || store_if.stored_crc == crc_last);
    end
    if (reset_last) begin
      reset_banks : assert (!current && !shift_if.bank_valid);
    end
    if (reset_seen && !start && (write || read) && accesses < COUNT_WIDTH'(2 ** AW)) begin
      words_in_order : assert (in_order);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (reset_seen && rst_n) begin
      cover_write_other : cover (ram_write && shift_if.bank_valid);
      cover_second_commit : cover (commit && current && shift_if.bank_valid);
    end
  end

endmodule
