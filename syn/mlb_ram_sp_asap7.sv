// ============================================================================
// mlb_ram_sp_asap7.sv : one-port RAM built from ASAP7 fakeram macros
// ============================================================================

module mlb_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk,
  input  logic                  ce,
  input  logic                  we,
  input  logic [ADDR_WIDTH-1:0] addr,
  input  logic [     WIDTH-1:0] wdata,
  output logic [     WIDTH-1:0] rdata
);

  // verilog_format: off
  localparam int unsigned MACRO_WORDS      = 256;
  localparam int unsigned MACRO_ADDR_WIDTH = 8;
  localparam int unsigned MACRO_WIDTH      = 32;
  localparam int unsigned ROWS             = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned COLUMNS          = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH     = COLUMNS * MACRO_WIDTH;
  // verilog_format: on

  logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
  logic [    PADDED_WIDTH-1:0] padded_wdata;
  logic [    PADDED_WIDTH-1:0] padded_rdata;
  logic [    PADDED_WIDTH-1:0] row_rdata    [ROWS];
  logic [            ROWS-1:0] row_enable;

  // ==========================================================================
  // Address and data
  // ==========================================================================
  // A store of fewer than 256 words ties the upper macro address bits low.
  if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_short_addr
    assign macro_addr = MACRO_ADDR_WIDTH'(addr);
  end else begin : g_full_addr
    assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
  end

  // unused upper bits of the last column write zero
  assign padded_wdata = PADDED_WIDTH'(wdata);
  assign rdata        = padded_rdata[WIDTH-1:0];

  // ==========================================================================
  // Rows
  // ==========================================================================
  if (ROWS == 1) begin : g_one_row
    assign row_enable   = ce;
    assign padded_rdata = row_rdata[0];
  end else begin : g_rows
    localparam int unsigned SELECT_WIDTH = $clog2(ROWS);

    logic [SELECT_WIDTH-1:0] select;
    logic [SELECT_WIDTH-1:0] read_select;

    assign select = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

    for (genvar row = 0; row < ROWS; row++) begin : g_enable
      assign row_enable[row] = ce && (select == SELECT_WIDTH'(row));
    end

    // Keep the row of the last read, so that rdata holds through writes
    // and idle cycles as a single macro's output does.
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        read_select <= select;
      end
    end

    assign padded_rdata = row_rdata[read_select];
  end

  // ==========================================================================
  // Macros
  // ==========================================================================
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (row_enable[row]),
        .we_in  (we),
        .addr_in(macro_addr),
        .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

endmodule
