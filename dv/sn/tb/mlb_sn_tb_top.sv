// ============================================================================
// mlb_sn_tb_top.sv : three-node scan network harness
// ============================================================================

`timescale 1ns / 1ps

module mlb_sn_tb_top #(
  parameter int unsigned BUS_WIDTH        = 16,
  parameter int unsigned NUM_CHANNELS     = 8,
  parameter int unsigned NUM_MEMS         = 2,
  parameter int unsigned MEM_ADDR_WIDTH   = 5,
  parameter int unsigned MEM_DATA_WIDTH   = 32,
  parameter int unsigned MEM_READ_LATENCY = 1,
  parameter int unsigned SPARE_ROWS       = 2,
  parameter int unsigned SPARE_COLS       = 2,
  parameter int unsigned ASYNC_NODE       = 0,
  parameter int unsigned CHAIN_LENGTH     = 4,
  parameter int unsigned CORE_WIDTH       = 4,

  localparam int unsigned NODES         = 3,
  localparam int unsigned CHANNELS      = (NUM_CHANNELS > 0) ? NUM_CHANNELS : 1,
  localparam int unsigned MEMS          = (NUM_MEMS > 0) ? NUM_MEMS : 1,
  localparam int unsigned ROWS_PER_MEM  = (SPARE_ROWS > 0) ? SPARE_ROWS : 1,
  localparam int unsigned COLS_PER_MEM  = (SPARE_COLS > 0) ? SPARE_COLS : 1,
  localparam int unsigned ROWS          = MEMS * ROWS_PER_MEM,
  localparam int unsigned COLS          = MEMS * COLS_PER_MEM,
  localparam int unsigned INDEX_WIDTH   = 6,
  localparam int unsigned FUNC_IN_WIDTH = 2 * CORE_WIDTH
) (
  // clocks and resets
  input logic             clk,
  input logic             in_clk,
  input logic [NODES-1:0] rst_n,
  input logic             sn_in_rst_n,

  // tester side of the bus
  input  logic                 sn_in_valid,
  input  logic                 sn_in_sop,
  input  logic [BUS_WIDTH-1:0] sn_in_data,
  output logic                 sn_out_valid,
  output logic                 sn_out_sop,
  output logic [BUS_WIDTH-1:0] sn_out_data,

  // every node's output, node 2 being the tail
  output logic [          NODES-1:0] bus_valid,
  output logic [          NODES-1:0] bus_sop,
  output logic [NODES*BUS_WIDTH-1:0] bus_data,

  // core handshakes
  output logic [NODES-1:0] quiesce_req,
  input  logic [NODES-1:0] quiesce_ack,
  output logic [NODES-1:0] core_reset_req,
  input  logic [NODES-1:0] core_reset_ack,

  // core scan, observed
  output logic [         NODES-1:0] core_clk,
  output logic [         NODES-1:0] core_scan_en,
  output logic [         NODES-1:0] scan_mode,
  output logic [NODES*CHANNELS-1:0] core_scan_in,
  output logic [NODES*CHANNELS-1:0] core_scan_out,

  // functional memory side
  input  logic [               NODES*MEMS-1:0] func_mem_en,
  input  logic [               NODES*MEMS-1:0] func_mem_we,
  input  logic [NODES*MEMS*MEM_ADDR_WIDTH-1:0] func_mem_addr,
  input  logic [NODES*MEMS*MEM_DATA_WIDTH-1:0] func_mem_wdata,
  output logic [NODES*MEMS*MEM_DATA_WIDTH-1:0] func_mem_rdata,

  // array side, observed
  output logic [               NODES*MEMS-1:0] mem_en,
  output logic [               NODES*MEMS-1:0] mem_we,
  output logic [NODES*MEMS*MEM_ADDR_WIDTH-1:0] mem_addr,
  output logic [NODES*MEMS*MEM_DATA_WIDTH-1:0] mem_wdata,
  output logic [NODES*MEMS*MEM_DATA_WIDTH-1:0] mem_rdata,

  // repair ports, observed
  output logic [               NODES*ROWS-1:0] mem_row_en,
  output logic [NODES*ROWS*MEM_ADDR_WIDTH-1:0] mem_row_addr,
  output logic [               NODES*COLS-1:0] mem_col_en,
  output logic [   NODES*COLS*INDEX_WIDTH-1:0] mem_col_idx,

  // repair chains
  input  logic [NODES-1:0] repair_shift,
  input  logic [NODES-1:0] repair_si,
  output logic [NODES-1:0] repair_so,
  input  logic [NODES-1:0] repair_update,
  input  logic [NODES-1:0] repair_wait,

  // status
  output logic [NODES-1:0] mbist_active,
  output logic [NODES-1:0] mbist_pass,
  output logic [NODES-1:0] mbist_fail,

  // testbench core controls, node 0
  input logic [FUNC_IN_WIDTH-1:0] core_func_in,
  input logic [              1:0] x_source,
  input logic                     fault_enable,
  input logic [              6:0] fault_chain,
  input logic [             10:0] fault_cell,
  input logic                     fault_value
);

  localparam logic [NODES*6-1:0] NODE_IDS = {6'd42, 6'd17, 6'd5};

  logic [          NODES-1:0] node_clk;
  logic [          NODES-1:0] node_in_clk;
  logic [          NODES-1:0] node_in_rst_n;
  logic [          NODES-1:0] in_valid;
  logic [          NODES-1:0] in_sop;
  logic [NODES*BUS_WIDTH-1:0] in_data;

  // ==========================================================================
  // Clocks and bus wiring
  // ==========================================================================
  // With ASYNC_NODE node 0 runs on in_clk, the clock of node 1's input
  // bridge, so the tester drives node 0 in that domain.
  if (ASYNC_NODE != 0) begin : g_async
    assign node_clk      = {clk, clk, in_clk};
    assign node_in_clk   = {clk, in_clk, in_clk};
    assign node_in_rst_n = {1'b1, sn_in_rst_n, 1'b1};
  end else begin : g_sync
    assign node_clk      = {NODES{clk}};
    assign node_in_clk   = {NODES{clk}};
    assign node_in_rst_n = {NODES{1'b1}};
  end

  assign in_valid     = {bus_valid[NODES-2:0], sn_in_valid};
  assign in_sop       = {bus_sop[NODES-2:0], sn_in_sop};
  assign in_data      = {bus_data[(NODES-1)*BUS_WIDTH-1:0], sn_in_data};

  assign sn_out_valid = bus_valid[NODES-1];
  assign sn_out_sop   = bus_sop[NODES-1];
  assign sn_out_data  = bus_data[(NODES-1)*BUS_WIDTH+:BUS_WIDTH];

  // ==========================================================================
  // Nodes
  // ==========================================================================
  for (genvar node = 0; node < NODES; node++) begin : g_node
    mlb_sn_top #(
      .BUS_WIDTH       (BUS_WIDTH),
      .IN_ASYNC        ((node == 1 && ASYNC_NODE != 0) ? 1 : 0),
      .NUM_CHANNELS    (NUM_CHANNELS),
      .NUM_MEMS        (NUM_MEMS),
      .MEM_ADDR_WIDTH  (MEM_ADDR_WIDTH),
      .MEM_DATA_WIDTH  (MEM_DATA_WIDTH),
      .MEM_READ_LATENCY(MEM_READ_LATENCY),
      .SPARE_ROWS      (SPARE_ROWS),
      .SPARE_COLS      (SPARE_COLS)
    ) u_node (
      .clk           (node_clk[node]),
      .rst_n         (rst_n[node]),
      .sn_in_clk     (node_in_clk[node]),
      .sn_in_rst_n   (node_in_rst_n[node]),
      .sn_in_valid   (in_valid[node]),
      .sn_in_sop     (in_sop[node]),
      .sn_in_data    (in_data[node*BUS_WIDTH+:BUS_WIDTH]),
      .sn_out_valid  (bus_valid[node]),
      .sn_out_sop    (bus_sop[node]),
      .sn_out_data   (bus_data[node*BUS_WIDTH+:BUS_WIDTH]),
      .node_id       (NODE_IDS[node*6+:6]),
      .quiesce_req   (quiesce_req[node]),
      .quiesce_ack   (quiesce_ack[node]),
      .core_reset_req(core_reset_req[node]),
      .core_reset_ack(core_reset_ack[node]),
      .core_clk      (core_clk[node]),
      .core_scan_en  (core_scan_en[node]),
      .core_scan_in  (core_scan_in[node*CHANNELS+:CHANNELS]),
      .core_scan_out (core_scan_out[node*CHANNELS+:CHANNELS]),
      .scan_mode     (scan_mode[node]),
      .func_mem_en   (func_mem_en[node*MEMS+:MEMS]),
      .func_mem_we   (func_mem_we[node*MEMS+:MEMS]),
      .func_mem_addr (func_mem_addr[node*MEMS*MEM_ADDR_WIDTH+:MEMS*MEM_ADDR_WIDTH]),
      .func_mem_wdata(func_mem_wdata[node*MEMS*MEM_DATA_WIDTH+:MEMS*MEM_DATA_WIDTH]),
      .func_mem_rdata(func_mem_rdata[node*MEMS*MEM_DATA_WIDTH+:MEMS*MEM_DATA_WIDTH]),
      .mem_en        (mem_en[node*MEMS+:MEMS]),
      .mem_we        (mem_we[node*MEMS+:MEMS]),
      .mem_addr      (mem_addr[node*MEMS*MEM_ADDR_WIDTH+:MEMS*MEM_ADDR_WIDTH]),
      .mem_wdata     (mem_wdata[node*MEMS*MEM_DATA_WIDTH+:MEMS*MEM_DATA_WIDTH]),
      .mem_rdata     (mem_rdata[node*MEMS*MEM_DATA_WIDTH+:MEMS*MEM_DATA_WIDTH]),
      .mem_row_en    (mem_row_en[node*ROWS+:ROWS]),
      .mem_row_addr  (mem_row_addr[node*ROWS*MEM_ADDR_WIDTH+:ROWS*MEM_ADDR_WIDTH]),
      .mem_col_en    (mem_col_en[node*COLS+:COLS]),
      .mem_col_idx   (mem_col_idx[node*COLS*INDEX_WIDTH+:COLS*INDEX_WIDTH]),
      .repair_shift  (repair_shift[node]),
      .repair_si     (repair_si[node]),
      .repair_so     (repair_so[node]),
      .repair_update (repair_update[node]),
      .repair_wait   (repair_wait[node]),
      .mbist_active  (mbist_active[node]),
      .mbist_pass    (mbist_pass[node]),
      .mbist_fail    (mbist_fail[node])
    );

    // ------------------------------------------------------------------------
    // Memories with spares
    // ------------------------------------------------------------------------
    if (NUM_MEMS > 0) begin : g_mems
      for (genvar mem = 0; mem < NUM_MEMS; mem++) begin : g_mem
        localparam int unsigned PORT = node * MEMS + mem;
        localparam int unsigned ROW_PORT = node * ROWS + mem * ROWS_PER_MEM;
        localparam int unsigned COL_PORT = node * COLS + mem * COLS_PER_MEM;

        mlb_sn_tb_mem #(
          .ADDR_WIDTH  (MEM_ADDR_WIDTH),
          .DATA_WIDTH  (MEM_DATA_WIDTH),
          .READ_LATENCY(MEM_READ_LATENCY),
          .SPARE_ROWS  (SPARE_ROWS),
          .SPARE_COLS  (SPARE_COLS)
        ) u_mem (
          .clk     (node_clk[node]),
          .en      (mem_en[PORT]),
          .we      (mem_we[PORT]),
          .addr    (mem_addr[PORT*MEM_ADDR_WIDTH+:MEM_ADDR_WIDTH]),
          .wdata   (mem_wdata[PORT*MEM_DATA_WIDTH+:MEM_DATA_WIDTH]),
          .rdata   (mem_rdata[PORT*MEM_DATA_WIDTH+:MEM_DATA_WIDTH]),
          .row_en  (mem_row_en[ROW_PORT+:ROWS_PER_MEM]),
          .row_addr(mem_row_addr[ROW_PORT*MEM_ADDR_WIDTH+:ROWS_PER_MEM*MEM_ADDR_WIDTH]),
          .col_en  (mem_col_en[COL_PORT+:COLS_PER_MEM]),
          .col_idx (mem_col_idx[COL_PORT*INDEX_WIDTH+:COLS_PER_MEM*INDEX_WIDTH])
        );
      end
    end else begin : g_no_mems
      assign mem_rdata[node*MEMS*MEM_DATA_WIDTH+:MEMS*MEM_DATA_WIDTH] = '0;
    end
  end

  // ==========================================================================
  // Scan cores
  // ==========================================================================
  // core_reset_ack holds each core in reset, as an SoC that follows the
  // node's integration rule would.
  if (NUM_CHANNELS > 0) begin : g_cores
    mlb_tb_core #(
      .NUM_CHAINS  (NUM_CHANNELS),
      .CHAIN_LENGTH(CHAIN_LENGTH),
      .WIDTH       (CORE_WIDTH),
      .NUM_FUNC_IN (FUNC_IN_WIDTH),
      .NUM_FUNC_OUT(FUNC_IN_WIDTH)
    ) u_core (
      .clk         (core_clk[0]),
      .rst         (core_reset_ack[0]),
      .scan_en     (core_scan_en[0]),
      .scan_in     (core_scan_in[0+:CHANNELS]),
      .scan_out    (core_scan_out[0+:CHANNELS]),
      .func_in     (core_func_in),
      .func_out    (),
      .x_source    (x_source),
      .fault_enable(fault_enable),
      .fault_chain (fault_chain),
      .fault_cell  (fault_cell),
      .fault_value (fault_value)
    );

    for (genvar node = 1; node < NODES; node++) begin : g_chain
      mlb_sn_tb_chain #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHAIN_LENGTH(CHAIN_LENGTH)
      ) u_chain (
        .clk     (core_clk[node]),
        .rst     (core_reset_ack[node]),
        .scan_en (core_scan_en[node]),
        .scan_in (core_scan_in[node*CHANNELS+:CHANNELS]),
        .scan_out(core_scan_out[node*CHANNELS+:CHANNELS])
      );
    end
  end else begin : g_no_cores
    assign core_scan_out = '0;
  end

endmodule
