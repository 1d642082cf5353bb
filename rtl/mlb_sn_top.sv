// ============================================================================
// mlb_sn_top.sv : scan network node top level
// ============================================================================

module mlb_sn_top
  import mlb_sn_pkg::*;
#(
  parameter int unsigned BUS_WIDTH        = 16,
  parameter int unsigned IN_ASYNC         = 0,
  parameter int unsigned NUM_CHANNELS     = 8,
  parameter int unsigned NUM_MEMS         = 2,
  parameter int unsigned MEM_ADDR_WIDTH   = 10,
  parameter int unsigned MEM_DATA_WIDTH   = 32,
  parameter int unsigned MEM_READ_LATENCY = 1,
  parameter int unsigned SPARE_ROWS       = 2,
  parameter int unsigned SPARE_COLS       = 2,

  // port widths, at least one bit where an option is off
  localparam int unsigned CHANNEL_PORTS = (NUM_CHANNELS > 0) ? NUM_CHANNELS : 1,
  localparam int unsigned MEM_PORTS     = (NUM_MEMS > 0) ? NUM_MEMS : 1,
  localparam int unsigned ROW_PORTS     = MEM_PORTS * ((SPARE_ROWS > 0) ? SPARE_ROWS : 1),
  localparam int unsigned COL_PORTS     = MEM_PORTS * ((SPARE_COLS > 0) ? SPARE_COLS : 1)
) (
  // clocks and resets
  input logic clk,
  input logic rst_n,
  input logic sn_in_clk,
  input logic sn_in_rst_n,

  // packet bus
  input  logic                     sn_in_valid,
  input  logic                     sn_in_sop,
  input  logic [    BUS_WIDTH-1:0] sn_in_data,
  output logic                     sn_out_valid,
  output logic                     sn_out_sop,
  output logic [    BUS_WIDTH-1:0] sn_out_data,
  input  logic [NODE_ID_WIDTH-1:0] node_id,

  // core handshakes
  output logic quiesce_req,
  input  logic quiesce_ack,
  output logic core_reset_req,
  input  logic core_reset_ack,

  // core scan
  output logic                     core_clk,
  output logic                     core_scan_en,
  output logic [CHANNEL_PORTS-1:0] core_scan_in,
  input  logic [CHANNEL_PORTS-1:0] core_scan_out,
  output logic                     scan_mode,

  // memories, functional side
  input  logic [               MEM_PORTS-1:0] func_mem_en,
  input  logic [               MEM_PORTS-1:0] func_mem_we,
  input  logic [MEM_PORTS*MEM_ADDR_WIDTH-1:0] func_mem_addr,
  input  logic [MEM_PORTS*MEM_DATA_WIDTH-1:0] func_mem_wdata,
  output logic [MEM_PORTS*MEM_DATA_WIDTH-1:0] func_mem_rdata,

  // memories, array side
  output logic [               MEM_PORTS-1:0] mem_en,
  output logic [               MEM_PORTS-1:0] mem_we,
  output logic [MEM_PORTS*MEM_ADDR_WIDTH-1:0] mem_addr,
  output logic [MEM_PORTS*MEM_DATA_WIDTH-1:0] mem_wdata,
  input  logic [MEM_PORTS*MEM_DATA_WIDTH-1:0] mem_rdata,

  // memories, repair
  output logic [                ROW_PORTS-1:0] mem_row_en,
  output logic [ ROW_PORTS*MEM_ADDR_WIDTH-1:0] mem_row_addr,
  output logic [                COL_PORTS-1:0] mem_col_en,
  output logic [COL_PORTS*BIT_INDEX_WIDTH-1:0] mem_col_idx,

  // repair chain
  input  logic repair_shift,
  input  logic repair_si,
  output logic repair_so,
  input  logic repair_update,
  input  logic repair_wait,

  // status
  output logic mbist_active,
  output logic mbist_pass,
  output logic mbist_fail
);

  localparam int unsigned CHANNEL_WIDTH = CHANNEL_PORTS;

  logic rst_sync_n;

  mlb_sn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) bus_if ();
  mlb_sn_ctl_if ctl_if ();
  mlb_sn_scan_if #(.BUS_WIDTH(BUS_WIDTH)) scan_if ();
  mlb_sn_cfg_if #(.CHANNEL_WIDTH(CHANNEL_WIDTH)) cfg_if ();
  mlb_sn_occ_if occ_if ();
  mlb_mbist_if #(
    .NUM_MEMS  (NUM_MEMS),
    .ADDR_WIDTH(MEM_ADDR_WIDTH),
    .DATA_WIDTH(MEM_DATA_WIDTH)
  ) mbist_if ();
  mlb_mbist_repair_if repair_if ();

  // ==========================================================================
  // Reset
  // ==========================================================================
  mlb_reset_sync u_reset_sync (
    .clk    (clk),
    .rst_n_i(rst_n),
    .rst_n_o(rst_sync_n)
  );

  // ==========================================================================
  // Input bridge
  // ==========================================================================
  if (IN_ASYNC != 0) begin : g_bridge
    mlb_sn_bridge #(
      .BUS_WIDTH(BUS_WIDTH)
    ) u_bridge (
      .sn_in_clk  (sn_in_clk),
      .sn_in_rst_n(sn_in_rst_n),
      .sn_in_valid(sn_in_valid),
      .sn_in_sop  (sn_in_sop),
      .sn_in_data (sn_in_data),
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .bus        (bus_if.source)
    );
  end else begin : g_direct
    logic unused_input_clock;

    // the bridge's clock and reset have no load without the bridge
    assign unused_input_clock = sn_in_clk ^ sn_in_rst_n;

    assign bus_if.valid       = sn_in_valid;
    assign bus_if.sop         = sn_in_sop;
    assign bus_if.mark        = 1'b0;
    assign bus_if.data        = sn_in_data;
  end

  // ==========================================================================
  // Link and registers
  // ==========================================================================
  assign scan_if.word = bus_if.data;

  mlb_sn_link #(
    .BUS_WIDTH(BUS_WIDTH)
  ) u_link (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .node_id     (node_id),
    .bus         (bus_if.sink),
    .ctl         (ctl_if.link),
    .scan        (scan_if.link),
    .sn_out_valid(sn_out_valid),
    .sn_out_sop  (sn_out_sop),
    .sn_out_data (sn_out_data)
  );

  mlb_sn_regs #(
    .BUS_WIDTH       (BUS_WIDTH),
    .IN_ASYNC        (IN_ASYNC),
    .NUM_CHANNELS    (NUM_CHANNELS),
    .NUM_MEMS        (NUM_MEMS),
    .MEM_ADDR_WIDTH  (MEM_ADDR_WIDTH),
    .MEM_DATA_WIDTH  (MEM_DATA_WIDTH),
    .MEM_READ_LATENCY(MEM_READ_LATENCY),
    .SPARE_ROWS      (SPARE_ROWS),
    .SPARE_COLS      (SPARE_COLS),
    .CHANNEL_WIDTH   (CHANNEL_WIDTH)
  ) u_regs (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .ctl           (ctl_if.regs),
    .cfg           (cfg_if.regs),
    .mbist         (mbist_if.regs),
    .repair        (repair_if.regs),
    .quiesce_req   (quiesce_req),
    .quiesce_ack   (quiesce_ack),
    .core_reset_req(core_reset_req),
    .core_reset_ack(core_reset_ack),
    .scan_mode     (scan_mode),
    .repair_update (repair_update),
    .repair_wait   (repair_wait),
    .mbist_active  (mbist_active),
    .mbist_pass    (mbist_pass),
    .mbist_fail    (mbist_fail)
  );

  // ==========================================================================
  // Scan host and core clock
  // ==========================================================================
  if (NUM_CHANNELS > 0) begin : g_scan
    mlb_sn_scan #(
      .BUS_WIDTH   (BUS_WIDTH),
      .NUM_CHANNELS(NUM_CHANNELS)
    ) u_scan (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .cfg          (cfg_if.scan),
      .link         (scan_if.scan),
      .occ          (occ_if.scan),
      .core_scan_in (core_scan_in),
      .core_scan_out(core_scan_out)
    );
  end else begin : g_no_scan
    logic [4:0] unused_scan;

    assign scan_if.unload_mask  = '0;
    assign scan_if.unload_bits  = '0;
    assign cfg_if.busy          = 1'b0;
    assign cfg_if.fail_event    = 1'b0;
    assign cfg_if.overrun_event = 1'b0;
    assign cfg_if.packets       = '0;
    assign cfg_if.fail_count    = '0;
    assign cfg_if.first_fail    = '0;
    assign cfg_if.fail_channels = '0;
    assign occ_if.shift         = 1'b0;
    assign occ_if.capture       = 1'b0;
    assign core_scan_in         = '0;

    // the scan host's inputs have no load without it
    assign unused_scan[0]       = ^{scan_if.start, scan_if.capture, scan_if.word_valid};
    assign unused_scan[1]       = ^{scan_if.last, scan_if.word_index, scan_if.word};
    assign unused_scan[2]       = ^{cfg_if.scan_enabled, cfg_if.clear, cfg_if.mode};
    assign unused_scan[3]       = ^{cfg_if.slice_offset, occ_if.reload, occ_if.busy};
    assign unused_scan[4]       = ^core_scan_out;
  end

  // The clock control stays in a memory-only node, because the core clock
  // must still stop while the collars hold the memories.
  mlb_sn_occ u_occ (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .cfg         (cfg_if.occ),
    .scan        (occ_if.occ),
    .core_clk    (core_clk),
    .core_scan_en(core_scan_en)
  );

  // ==========================================================================
  // Memory BIST and repair
  // ==========================================================================
  if (NUM_MEMS > 0) begin : g_mbist
    mlb_mbist_mem_if #(
      .NUM_MEMS  (NUM_MEMS),
      .ADDR_WIDTH(MEM_ADDR_WIDTH),
      .DATA_WIDTH(MEM_DATA_WIDTH)
    ) mem_if ();

    mlb_mbist_ra_if #(
      .ADDR_WIDTH(MEM_ADDR_WIDTH),
      .DATA_WIDTH(MEM_DATA_WIDTH),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
    ) ra_if ();

    mlb_mbist_seq #(
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_WIDTH  (MEM_ADDR_WIDTH),
      .DATA_WIDTH  (MEM_DATA_WIDTH),
      .READ_LATENCY(MEM_READ_LATENCY)
    ) u_seq (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .mbist(mbist_if.seq),
      .mem  (mem_if.seq),
      .ra   (ra_if.seq)
    );

    for (genvar m = 0; m < NUM_MEMS; m++) begin : g_collar
      mlb_mbist_collar #(
        .INDEX       (m),
        .NUM_MEMS    (NUM_MEMS),
        .ADDR_WIDTH  (MEM_ADDR_WIDTH),
        .DATA_WIDTH  (MEM_DATA_WIDTH),
        .READ_LATENCY(MEM_READ_LATENCY)
      ) u_collar (
        .clk       (clk),
        .rst_n     (rst_sync_n),
        .cfg       (cfg_if.collar),
        .mem       (mem_if.collar),
        .func_en   (func_mem_en[m]),
        .func_we   (func_mem_we[m]),
        .func_addr (func_mem_addr[m*MEM_ADDR_WIDTH+:MEM_ADDR_WIDTH]),
        .func_wdata(func_mem_wdata[m*MEM_DATA_WIDTH+:MEM_DATA_WIDTH]),
        .func_rdata(func_mem_rdata[m*MEM_DATA_WIDTH+:MEM_DATA_WIDTH]),
        .mem_en    (mem_en[m]),
        .mem_we    (mem_we[m]),
        .mem_addr  (mem_addr[m*MEM_ADDR_WIDTH+:MEM_ADDR_WIDTH]),
        .mem_wdata (mem_wdata[m*MEM_DATA_WIDTH+:MEM_DATA_WIDTH]),
        .mem_rdata (mem_rdata[m*MEM_DATA_WIDTH+:MEM_DATA_WIDTH]),
        .read_data (mem_if.read_data[m])
      );
    end

    mlb_mbist_bira #(
      .NUM_MEMS  (NUM_MEMS),
      .ADDR_WIDTH(MEM_ADDR_WIDTH),
      .DATA_WIDTH(MEM_DATA_WIDTH),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
    ) u_bira (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .ra   (ra_if.bira)
    );

    mlb_mbist_repair #(
      .NUM_MEMS  (NUM_MEMS),
      .ADDR_WIDTH(MEM_ADDR_WIDTH),
      .DATA_WIDTH(MEM_DATA_WIDTH),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
    ) u_repair (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .ra          (ra_if.repair),
      .regs        (repair_if.repair),
      .repair_shift(repair_shift),
      .repair_si   (repair_si),
      .repair_so   (repair_so),
      .row_en      (mem_row_en),
      .row_addr    (mem_row_addr),
      .col_en      (mem_col_en),
      .col_idx     (mem_col_idx)
    );
  end else begin : g_no_mbist
    logic [5:0] unused_mbist;

    assign mbist_if.done         = 1'b0;
    assign mbist_if.result       = '0;
    assign mbist_if.first_valid  = 1'b0;
    assign mbist_if.first_mem    = '0;
    assign mbist_if.first_addr   = '0;
    assign mbist_if.first_bits   = '0;
    assign mbist_if.fail_count   = '0;
    assign repair_if.rdata       = '0;
    assign repair_if.wdata_valid = 1'b0;
    assign repair_if.shifting    = 1'b0;
    assign func_mem_rdata        = '0;
    assign mem_en                = '0;
    assign mem_we                = '0;
    assign mem_addr              = '0;
    assign mem_wdata             = '0;
    assign mem_row_en            = '0;
    assign mem_row_addr          = '0;
    assign mem_col_en            = '0;
    assign mem_col_idx           = '0;
    assign repair_so             = 1'b0;

    // the BIST and repair inputs have no load without them
    assign unused_mbist[0]       = ^{mbist_if.start, mbist_if.abort, mbist_if.select};
    assign unused_mbist[1]       = ^{mbist_if.background, mbist_if.repair_en, mbist_if.march};
    assign unused_mbist[2]       = ^{repair_if.index, repair_if.write, repair_if.wdata};
    assign unused_mbist[3]       = ^{repair_if.apply, repair_if.bist_active, func_mem_en};
    assign unused_mbist[4]       = ^{func_mem_we, func_mem_addr, func_mem_wdata, mem_rdata};
    assign unused_mbist[5]       = ^{repair_shift, repair_si};
  end

endmodule
