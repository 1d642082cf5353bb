// ============================================================================
// mlb_ls_store_chk.sv : checkpoint store bank and address assertions
// ============================================================================

module mlb_ls_store_chk
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 512,

  localparam int unsigned RAM_ADDR_WIDTH = bank_addr_bits(NUM_CHAINS, CHAIN_LENGTH) + 1
) (
  input logic clk,
  input logic rst_n,

  // sequencer
  input logic start,
  input logic restore,
  input logic commit,

  // scan unit
  input logic                   write,
  input logic                   read,
  input logic [STORE_WIDTH-1:0] crc,

  // store state
  input logic                      current,
  input logic                      valid,
  input logic [   STORE_WIDTH-1:0] stored_crc,
  input logic [RAM_ADDR_WIDTH-1:0] address
);

  // verilog_format: off
  localparam int unsigned WORDS           = bank_words(NUM_CHAINS, CHAIN_LENGTH);
  localparam int unsigned WORD_ADDR_WIDTH = RAM_ADDR_WIDTH - 1;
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
  // Word index within the bank
  // ==========================================================================
  logic [WORD_ADDR_WIDTH:0] word_index;

  if (WORD_ADDR_WIDTH > 0) begin : g_word
    assign word_index = {1'b0, address[WORD_ADDR_WIDTH-1:0]};
  end else begin : g_single_word
    assign word_index = '0;
  end

  // ==========================================================================
  // Accesses
  // ==========================================================================
  current_bank_never_written :
  assert property (@(posedge clk) disable iff (!checking)
    write |-> address[RAM_ADDR_WIDTH-1] != current);

  read_from_current_bank :
  assert property (@(posedge clk) disable iff (!checking)
    read |-> address[RAM_ADDR_WIDTH-1] == current);

  one_access_per_cycle :
  assert property (@(posedge clk) disable iff (!checking) !(write && read));

  word_address_in_range :
  assert property (@(posedge clk) disable iff (!checking)
    (write || read) |-> word_index < (WORD_ADDR_WIDTH + 1)'(WORDS));

  first_access_at_word_zero :
  assert property (@(posedge clk) disable iff (!checking) start |=> word_index == '0);

  // ==========================================================================
  // Word order
  // ==========================================================================
  // position counts the accesses of the current shift and restarts at every
  // start, whatever came before. It is one bit wider than the word address,
  // so that an access past the last word fails even where the address wraps.
  logic [WORD_ADDR_WIDTH:0] position;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      position <= '0;
    end else if ((write || read) && position != '1) begin
      position <= position + 1'b1;
    end
  end

  words_in_address_order :
  assert property (@(posedge clk) disable iff (!checking)
    (write || read) |-> word_index == position && position < (WORD_ADDR_WIDTH + 1)'(WORDS));

  // ==========================================================================
  // Banks
  // ==========================================================================
  commit_only_after_checkpoint :
  assert property (@(posedge clk) disable iff (!checking) commit |-> !restore && !start);

  banks_invalid_after_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !valid && !current);

  commit_makes_written_bank_current :
  assert property (@(posedge clk) disable iff (!checking) commit |=> valid && current != $past(
      current
  ) && stored_crc == $past(
      crc
  ));

  bank_kept_without_commit :
  assert property (@(posedge clk) disable iff (!checking) !commit |=> $stable(
      current
  ) && $stable(
      valid
  ) && $stable(
      stored_crc
  ));

endmodule

bind mlb_ls_store mlb_ls_store_chk #(
  .NUM_CHAINS  (NUM_CHAINS),
  .CHAIN_LENGTH(CHAIN_LENGTH)
) u_mlb_ls_store_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .start     (shift.start),
  .restore   (shift.restore),
  .commit    (shift.commit),
  .write     (store.write),
  .read      (store.read),
  .crc       (store.crc),
  .current   (current),
  .valid     (valid),
  .stored_crc(stored_crc),
  .address   (address)
);
