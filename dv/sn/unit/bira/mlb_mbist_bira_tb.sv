// ============================================================================
// mlb_mbist_bira_tb.sv : analysis and repair harness, every spare setting
// ============================================================================

module mlb_mbist_bira_tb
  import mlb_sn_pkg::*;
#(
  parameter int unsigned ADDR_WIDTH  = 10,
  parameter int unsigned DATA_WIDTH  = 32,
  parameter int unsigned REPAIR_MEMS = 2,

  // one instance per setting, rows = setting / 3, columns = setting mod 3
  localparam int unsigned SETTINGS        = (MAX_SPARES + 1) * (MAX_SPARES + 1),
  localparam int unsigned SPARE_PORTS     = SETTINGS * MAX_SPARES,
  localparam int unsigned MEM_SPARE_PORTS = SPARE_PORTS * REPAIR_MEMS
) (
  input logic clk,
  input logic rst_n,

  // March engine stand-in
  input logic                       pass_start,
  input logic                       pass_end,
  input logic [MEM_INDEX_WIDTH-1:0] mem,
  input logic                       fail_valid,
  input logic [     ADDR_WIDTH-1:0] fail_addr,
  input logic [     DATA_WIDTH-1:0] fail_bits,
  input logic                       clear,
  input logic                       load,
  input logic                       commit,
  input logic                       restore,

  // allocations, setting s spare k at s * MAX_SPARES + k
  output logic [                   SETTINGS-1:0] done,
  output logic [                   SETTINGS-1:0] repairable,
  output logic [                SPARE_PORTS-1:0] row_enable,
  output logic [     SPARE_PORTS*ADDR_WIDTH-1:0] row_addr,
  output logic [                SPARE_PORTS-1:0] col_enable,
  output logic [SPARE_PORTS*BIT_INDEX_WIDTH-1:0] col_index,

  // register file stand-in
  input  logic [          MEM_INDEX_WIDTH:0] index,
  input  logic                               write,
  input  logic [         REG_DATA_WIDTH-1:0] wdata,
  input  logic                               apply,
  input  logic                               bist_active,
  output logic [SETTINGS*REG_DATA_WIDTH-1:0] rdata,
  output logic [               SETTINGS-1:0] wdata_valid,
  output logic [               SETTINGS-1:0] shifting,

  // repair chain and ports, setting s memory m spare k at
  // (s * REPAIR_MEMS + m) * MAX_SPARES + k
  input  logic                                       repair_shift,
  input  logic                                       repair_si,
  output logic [                       SETTINGS-1:0] repair_so,
  output logic [                MEM_SPARE_PORTS-1:0] mem_row_en,
  output logic [     MEM_SPARE_PORTS*ADDR_WIDTH-1:0] mem_row_addr,
  output logic [                MEM_SPARE_PORTS-1:0] mem_col_en,
  output logic [MEM_SPARE_PORTS*BIT_INDEX_WIDTH-1:0] mem_col_idx
);

  // Random initial values can make Verilator see a clk edge at time zero,
  // before the test drives rst_n. The units are held in reset there.
  logic started = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign unit_rst_n = rst_n && started;

  for (genvar setting = 0; setting < SETTINGS; setting++) begin : g_setting
    localparam int unsigned ROWS = setting / (MAX_SPARES + 1);
    localparam int unsigned COLS = setting % (MAX_SPARES + 1);
    localparam int unsigned ROW_SLOTS = (ROWS > 0) ? ROWS : 1;
    localparam int unsigned COL_SLOTS = (COLS > 0) ? COLS : 1;

    mlb_mbist_ra_if #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .SPARE_ROWS(ROWS),
      .SPARE_COLS(COLS)
    ) ra_if ();

    mlb_mbist_repair_if repair_if ();

    logic [                REPAIR_MEMS*ROW_SLOTS-1:0] unit_row_en;
    logic [     REPAIR_MEMS*ROW_SLOTS*ADDR_WIDTH-1:0] unit_row_addr;
    logic [                REPAIR_MEMS*COL_SLOTS-1:0] unit_col_en;
    logic [REPAIR_MEMS*COL_SLOTS*BIT_INDEX_WIDTH-1:0] unit_col_idx;

    // ========================================================================
    // Stimulus
    // ========================================================================
    assign ra_if.pass_start      = pass_start;
    assign ra_if.pass_end        = pass_end;
    assign ra_if.mem             = mem;
    assign ra_if.fail_valid      = fail_valid;
    assign ra_if.fail_addr       = fail_addr;
    assign ra_if.fail_bits       = fail_bits;
    assign ra_if.clear           = clear;
    assign ra_if.load            = load;
    assign ra_if.commit          = commit;
    assign ra_if.restore         = restore;

    assign repair_if.index       = index;
    assign repair_if.write       = write;
    assign repair_if.wdata       = wdata;
    assign repair_if.apply       = apply;
    assign repair_if.bist_active = bist_active;

    // ========================================================================
    // Units under test
    // ========================================================================
    mlb_mbist_bira #(
      .NUM_MEMS  (REPAIR_MEMS),
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .SPARE_ROWS(ROWS),
      .SPARE_COLS(COLS)
    ) u_bira (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .ra   (ra_if.bira)
    );

    mlb_mbist_repair #(
      .NUM_MEMS  (REPAIR_MEMS),
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .SPARE_ROWS(ROWS),
      .SPARE_COLS(COLS)
    ) u_repair (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .ra          (ra_if.repair),
      .regs        (repair_if.repair),
      .repair_shift(repair_shift),
      .repair_si   (repair_si),
      .repair_so   (repair_so[setting]),
      .row_en      (unit_row_en),
      .row_addr    (unit_row_addr),
      .col_en      (unit_col_en),
      .col_idx     (unit_col_idx)
    );

    // ========================================================================
    // Flattened results, absent spares read zero
    // ========================================================================
    assign done[setting]                                 = ra_if.done;
    assign repairable[setting]                           = ra_if.repairable;
    assign rdata[setting*REG_DATA_WIDTH+:REG_DATA_WIDTH] = repair_if.rdata;
    assign wdata_valid[setting]                          = repair_if.wdata_valid;
    assign shifting[setting]                             = repair_if.shifting;

    for (genvar slot = 0; slot < MAX_SPARES; slot++) begin : g_slot
      localparam int unsigned PORT = setting * MAX_SPARES + slot;

      if (slot < ROWS) begin : g_row
        assign row_enable[PORT]                      = ra_if.row_enable[slot];
        assign row_addr[PORT*ADDR_WIDTH+:ADDR_WIDTH] = ra_if.row_addr[slot];
      end else begin : g_no_row
        assign row_enable[PORT]                      = 1'b0;
        assign row_addr[PORT*ADDR_WIDTH+:ADDR_WIDTH] = '0;
      end

      if (slot < COLS) begin : g_col
        assign col_enable[PORT]                                 = ra_if.col_enable[slot];
        assign col_index[PORT*BIT_INDEX_WIDTH+:BIT_INDEX_WIDTH] = ra_if.col_index[slot];
      end else begin : g_no_col
        assign col_enable[PORT]                                 = 1'b0;
        assign col_index[PORT*BIT_INDEX_WIDTH+:BIT_INDEX_WIDTH] = '0;
      end

      for (genvar unit_mem = 0; unit_mem < REPAIR_MEMS; unit_mem++) begin : g_mem
        localparam int unsigned MEM_PORT = (setting * REPAIR_MEMS + unit_mem) * MAX_SPARES + slot;
        localparam int unsigned ROW_PORT = unit_mem * ROW_SLOTS + slot;
        localparam int unsigned COL_PORT = unit_mem * COL_SLOTS + slot;

        if (slot < ROW_SLOTS) begin : g_row
          assign mem_row_en[MEM_PORT] = unit_row_en[ROW_PORT];
          assign mem_row_addr[MEM_PORT*ADDR_WIDTH+:ADDR_WIDTH] =
              unit_row_addr[ROW_PORT*ADDR_WIDTH+:ADDR_WIDTH];
        end else begin : g_no_row
          assign mem_row_en[MEM_PORT]                          = 1'b0;
          assign mem_row_addr[MEM_PORT*ADDR_WIDTH+:ADDR_WIDTH] = '0;
        end

        if (slot < COL_SLOTS) begin : g_col
          assign mem_col_en[MEM_PORT] = unit_col_en[COL_PORT];
          assign mem_col_idx[MEM_PORT*BIT_INDEX_WIDTH+:BIT_INDEX_WIDTH] =
              unit_col_idx[COL_PORT*BIT_INDEX_WIDTH+:BIT_INDEX_WIDTH];
        end else begin : g_no_col
          assign mem_col_en[MEM_PORT]                                   = 1'b0;
          assign mem_col_idx[MEM_PORT*BIT_INDEX_WIDTH+:BIT_INDEX_WIDTH] = '0;
        end
      end
    end
  end

endmodule
