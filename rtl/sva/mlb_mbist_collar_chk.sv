// ============================================================================
// mlb_mbist_collar_chk.sv : collar select and read pipeline assertions
// ============================================================================

module mlb_mbist_collar_chk
  import mlb_sn_pkg::*;
#(
  parameter int unsigned INDEX        = 0,
  parameter int unsigned ADDR_WIDTH   = 10,
  parameter int unsigned DATA_WIDTH   = 32,
  parameter int unsigned READ_LATENCY = 1
) (
  input logic clk,
  input logic rst_n,
  input logic hold,

  // engine side
  input logic [MEM_INDEX_WIDTH-1:0] engine_sel,
  input logic                       engine_en,
  input logic                       engine_we,
  input logic [     ADDR_WIDTH-1:0] engine_addr,
  input logic [                1:0] write_pattern,
  input logic [MEM_INDEX_WIDTH-1:0] cmp_sel,
  input logic                       cmp_valid,

  // functional and memory sides
  input logic                  func_en,
  input logic                  func_we,
  input logic [ADDR_WIDTH-1:0] func_addr,
  input logic [DATA_WIDTH-1:0] func_wdata,
  input logic [DATA_WIDTH-1:0] func_rdata,
  input logic                  mem_en,
  input logic                  mem_we,
  input logic [ADDR_WIDTH-1:0] mem_addr,
  input logic [DATA_WIDTH-1:0] mem_wdata,
  input logic [DATA_WIDTH-1:0] mem_rdata,
  input logic [DATA_WIDTH-1:0] read_data
);

  // ==========================================================================
  // Arming
  // ==========================================================================
  // The checker arms after two reset edges in a row, from declared zeros.
  // In simulation the synchronized reset and every flop start from random
  // values, and a spurious first edge can reach some flops only.
  logic reset_held = 1'b0;
  logic armed = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held) begin
      armed <= 1'b1;
    end
  end

  assign checking = rst_n && armed;

  localparam logic [MEM_INDEX_WIDTH-1:0] SELF = MEM_INDEX_WIDTH'(INDEX);

  logic                  engine_hit;
  logic                  engine_read;
  logic                  compare_hit;
  logic [DATA_WIDTH-1:0] engine_wdata;

  for (genvar b = 0; b < DATA_WIDTH; b++) begin : g_wdata
    assign engine_wdata[b] = write_pattern[b%2];
  end

  assign engine_hit  = engine_en && engine_sel == SELF;
  assign engine_read = hold && engine_hit && !engine_we;
  assign compare_hit = cmp_valid && cmp_sel == SELF;

  // ==========================================================================
  // Helper state
  // ==========================================================================
  // read_history[s] is an engine read s + 1 edges ago
  logic [READ_LATENCY:0] read_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_history <= '0;
    end else begin
      read_history <= (READ_LATENCY + 1)'({read_history, engine_read});
    end
  end

  // ==========================================================================
  // Request select
  // ==========================================================================
  functional_passes :
  assert property (@(posedge clk) disable iff (!checking)
    !hold |-> mem_en == func_en && mem_we == func_we && mem_addr == func_addr
              && mem_wdata == func_wdata);

  engine_drives_held_memory :
  assert property (@(posedge clk) disable iff (!checking)
    hold |-> mem_en == engine_hit && mem_we == engine_we && mem_addr == engine_addr
             && mem_wdata == engine_wdata);

  no_engine_request_released :
  assert property (@(posedge clk) disable iff (!checking) engine_hit |-> hold);

  read_data_passes :
  assert property (@(posedge clk) disable iff (!checking) func_rdata == mem_rdata);

  // ==========================================================================
  // Read data and compare timing
  // ==========================================================================
  read_data_sampled :
  assert property (@(posedge clk) disable iff (!checking) read_data == $past(mem_rdata));

  read_compared :
  assert property (@(posedge clk) disable iff (!checking)
    engine_read |-> ##(READ_LATENCY + 1) compare_hit);

  compare_after_read :
  assert property (@(posedge clk) disable iff (!checking) compare_hit |-> read_history[READ_LATENCY]);

endmodule

bind mlb_mbist_collar mlb_mbist_collar_chk #(
  .INDEX       (INDEX),
  .ADDR_WIDTH  (ADDR_WIDTH),
  .DATA_WIDTH  (DATA_WIDTH),
  .READ_LATENCY(READ_LATENCY)
) u_mlb_mbist_collar_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .hold         (cfg.hold),
  .engine_sel   (mem.sel),
  .engine_en    (mem.en),
  .engine_we    (mem.we),
  .engine_addr  (mem.addr),
  .write_pattern(mem.write_pattern),
  .cmp_sel      (mem.cmp_sel),
  .cmp_valid    (mem.cmp_valid),
  .func_en      (func_en),
  .func_we      (func_we),
  .func_addr    (func_addr),
  .func_wdata   (func_wdata),
  .func_rdata   (func_rdata),
  .mem_en       (mem_en),
  .mem_we       (mem_we),
  .mem_addr     (mem_addr),
  .mem_wdata    (mem_wdata),
  .mem_rdata    (mem_rdata),
  .read_data    (read_data)
);
