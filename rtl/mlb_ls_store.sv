// ============================================================================
// mlb_ls_store.sv : two-bank checkpoint store and stored CRC
// ============================================================================

module mlb_ls_store
  import mlb_ls_pkg::*;
#(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 512
) (
  input logic                 clk,
  input logic                 rst_n,
        mlb_ls_shift_if.store shift,
        mlb_ls_store_if.store store
);

  // verilog_format: off
  localparam int unsigned WORD_ADDR_WIDTH = bank_addr_bits(NUM_CHAINS, CHAIN_LENGTH);
  localparam int unsigned RAM_ADDR_WIDTH  = WORD_ADDR_WIDTH + 1;
  localparam int unsigned RAM_DEPTH       = 2 ** RAM_ADDR_WIDTH;
  // verilog_format: on

  logic                      access;
  logic                      bank_select;
  logic [RAM_ADDR_WIDTH-1:0] address;
  logic                      current;
  logic                      valid;
  logic [   STORE_WIDTH-1:0] stored_crc;
  logic                      crc_clk;

  // ==========================================================================
  // Word address
  // ==========================================================================
  // Writes go to the other bank and reads to the current one, so the
  // current bank cannot be written whatever the scan unit requests.
  assign access      = store.write || store.read;
  assign bank_select = current ^ store.write;

  if (WORD_ADDR_WIDTH > 0) begin : g_word
    logic [WORD_ADDR_WIDTH-1:0] word;

    always_ff @(posedge clk) begin
      if (!rst_n || shift.start) begin
        word <= '0;
      end else if (access) begin
        word <= word + 1'b1;
      end
    end

    assign address = {bank_select, word};
  end else begin : g_single_word
    assign address = bank_select;
  end

  // ==========================================================================
  // RAM
  // ==========================================================================
  mlb_ram_sp #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(STORE_WIDTH)
  ) u_ram (
    .clk  (clk),
    .ce   (access),
    .we   (store.write),
    .addr (address),
    .wdata(store.wdata),
    .rdata(store.rdata)
  );

  // ==========================================================================
  // Banks and stored CRC
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= 1'b0;
      valid   <= 1'b0;
    end else if (shift.commit) begin
      current <= !current;
      valid   <= 1'b1;
    end
  end

  // The stored CRC loads only at a commit, through a gated clock. It has
  // no reset because a restore needs a valid bank and so a commit.
  mlb_clock_gate u_crc_gate (
    .clk_i   (clk),
    .enable_i(shift.commit),
    .clk_o   (crc_clk)
  );

  always_ff @(posedge crc_clk) begin
    stored_crc <= store.crc;
  end

  assign shift.bank_valid   = valid;
  assign shift.bank_current = current;
  assign store.stored_crc   = stored_crc;

endmodule
