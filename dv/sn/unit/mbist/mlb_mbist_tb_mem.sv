// ============================================================================
// mlb_mbist_tb_mem.sv : behavioural memory with stuck-at and coupling faults
// ============================================================================

module mlb_mbist_tb_mem
  import mlb_sn_pkg::*;
#(
  parameter int unsigned ADDR_WIDTH   = 10,
  parameter int unsigned DATA_WIDTH   = 32,
  parameter int unsigned READ_LATENCY = 1
) (
  input logic clk,

  // memory port
  input  logic                  en,
  input  logic                  we,
  input  logic [ADDR_WIDTH-1:0] addr,
  input  logic [DATA_WIDTH-1:0] wdata,
  output logic [DATA_WIDTH-1:0] rdata,

  // clears every word at the next edge
  input logic wipe,

  // stuck-at cell
  input logic                       stuck_en,
  input logic [     ADDR_WIDTH-1:0] stuck_addr,
  input logic [BIT_INDEX_WIDTH-1:0] stuck_bit,
  input logic                       stuck_value,

  // idempotent coupling: a transition of the aggressor forces the victim
  input logic                       couple_en,
  input logic [     ADDR_WIDTH-1:0] couple_aggressor_addr,
  input logic [BIT_INDEX_WIDTH-1:0] couple_aggressor_bit,
  input logic                       couple_rise,
  input logic [     ADDR_WIDTH-1:0] couple_victim_addr,
  input logic [BIT_INDEX_WIDTH-1:0] couple_victim_bit,
  input logic                       couple_value
);

  localparam int unsigned WORDS = 1 << ADDR_WIDTH;

  logic [  DATA_WIDTH-1:0] cells          [       WORDS];
  logic [  DATA_WIDTH-1:0] read_word;
  logic [  DATA_WIDTH-1:0] pipe           [READ_LATENCY];
  logic [READ_LATENCY-1:0] pipe_valid;
  logic                    aggressor_flip;

  // stored word with the stuck cell forced
  always_comb begin
    read_word = cells[addr];
    if (stuck_en && addr == stuck_addr) begin
      read_word[stuck_bit] = stuck_value;
    end
  end

  // ==========================================================================
  // Array
  // ==========================================================================
  assign aggressor_flip = couple_en && en && we && addr == couple_aggressor_addr
                          && cells[addr][couple_aggressor_bit] != wdata[couple_aggressor_bit]
                          && wdata[couple_aggressor_bit] == couple_rise;

  // the victim write comes last, so it also wins inside the aggressor word
  always_ff @(posedge clk) begin
    if (wipe) begin
      for (int w = 0; w < WORDS; w++) begin
        cells[w] <= '0;
      end
    end else begin
      if (en && we) begin
        cells[addr] <= wdata;
      end
      if (aggressor_flip) begin
        cells[couple_victim_addr][couple_victim_bit] <= couple_value;
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================
  // Outside the valid cycle the port shows the complement of the last word,
  // so a compare at the wrong edge fails on every bit.
  always_ff @(posedge clk) begin
    pipe_valid <= READ_LATENCY'({pipe_valid, en && !we});
    pipe[0]    <= read_word;
    for (int s = 1; s < READ_LATENCY; s++) begin
      pipe[s] <= pipe[s-1];
    end
  end

  always_comb begin
    rdata = pipe[READ_LATENCY-1];
    if (!pipe_valid[READ_LATENCY-1]) begin
      rdata = ~rdata;
    end
  end

endmodule
