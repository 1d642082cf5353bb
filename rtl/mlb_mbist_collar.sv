// ============================================================================
// mlb_mbist_collar.sv : memory request select, read register and compare
// ============================================================================

module mlb_mbist_collar
  import mlb_sn_pkg::*;
#(
  parameter int unsigned INDEX        = 0,
  parameter int unsigned NUM_MEMS     = 2,
  parameter int unsigned ADDR_WIDTH   = 10,
  parameter int unsigned DATA_WIDTH   = 32,
  parameter int unsigned READ_LATENCY = 1
) (
  input logic                   clk,
  input logic                   rst_n,
        mlb_sn_cfg_if.collar    cfg,
        mlb_mbist_mem_if.collar mem,

  // functional side
  input  logic                  func_en,
  input  logic                  func_we,
  input  logic [ADDR_WIDTH-1:0] func_addr,
  input  logic [DATA_WIDTH-1:0] func_wdata,
  output logic [DATA_WIDTH-1:0] func_rdata,

  // memory side
  output logic                  mem_en,
  output logic                  mem_we,
  output logic [ADDR_WIDTH-1:0] mem_addr,
  output logic [DATA_WIDTH-1:0] mem_wdata,
  input  logic [DATA_WIDTH-1:0] mem_rdata,

  // read data register, to the engine
  output logic [DATA_WIDTH-1:0] read_data
);

  localparam logic [MEM_INDEX_WIDTH-1:0] SELF = MEM_INDEX_WIDTH'(INDEX);

  if (INDEX >= NUM_MEMS) begin : g_index_check
    $error("mlb_mbist_collar INDEX must be below NUM_MEMS");
  end

  logic                  engine_en;
  logic [DATA_WIDTH-1:0] engine_wdata;

  // ==========================================================================
  // Request select
  // ==========================================================================
  assign engine_en = mem.en && (mem.sel == SELF);

  for (genvar b = 0; b < DATA_WIDTH; b++) begin : g_wdata
    assign engine_wdata[b] = mem.write_pattern[b%2];
  end

  assign mem_en     = cfg.hold ? engine_en : func_en;
  assign mem_we     = cfg.hold ? mem.we : func_we;
  assign mem_addr   = cfg.hold ? mem.addr : func_addr;
  assign mem_wdata  = cfg.hold ? engine_wdata : func_wdata;
  assign func_rdata = mem_rdata;

  // ==========================================================================
  // Read data register
  // ==========================================================================
  // The register loads at every edge. The engine compares only the word
  // taken READ_LATENCY edges after one of its reads, and an enable would
  // cost a multiplexer per bit.
  always_ff @(posedge clk) begin
    read_data <= mem_rdata;
  end

endmodule
