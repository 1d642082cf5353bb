// ============================================================================
// mlb_sn_pkg.sv : scan network node widths, fields and codes
// ============================================================================

package mlb_sn_pkg;

  // Constant tables keep their column alignment.
  // verilog_format: off

  // --------------------------------------------------------------------------
  // Packet header
  // --------------------------------------------------------------------------
  localparam int unsigned HEADER_WIDTH     = 16;
  localparam int unsigned REG_DATA_WIDTH   = 32;
  localparam int unsigned NODE_ID_WIDTH    = 6;
  localparam int unsigned REG_ADDR_WIDTH   = 7;
  localparam int unsigned TYPE_WIDTH       = 2;
  localparam int unsigned HEADER_REG_LSB   = 0;
  localparam int unsigned HEADER_CAPTURE   = 7;
  localparam int unsigned HEADER_NODE_LSB  = 8;
  localparam int unsigned HEADER_TYPE_LSB  = 14;
  localparam logic [NODE_ID_WIDTH-1:0] NODE_BROADCAST = 6'd63;

  typedef enum logic [TYPE_WIDTH-1:0] {
    PKT_RESERVED = 2'd0,
    PKT_WRITE    = 2'd1,
    PKT_READ     = 2'd2,
    PKT_SCAN     = 2'd3
  } packet_type_e;

  // status word bits
  localparam int unsigned STATUS_TAKEN   = 0;
  localparam int unsigned STATUS_REFUSED = 1;

  // --------------------------------------------------------------------------
  // Scan host
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_CHANNELS        = 32;
  localparam int unsigned PACKET_WORDS_WIDTH  = 6;
  localparam int unsigned SLICE_OFFSET_WIDTH  = 11;
  localparam int unsigned SETTLE_WIDTH        = 3;
  localparam int unsigned SETTLE_MIN          = 1;
  localparam int unsigned SETTLE_MAX          = 6;
  localparam int unsigned SETTLE_RESET        = 2;
  localparam int unsigned PACKET_WORDS_RESET  = 4;
  localparam int unsigned SCAN_FAIL_COUNT_WIDTH = 16;
  localparam int unsigned SCAN_PACKET_WIDTH   = 24;
  // clk cycles from the last payload word to the next slice's first word
  localparam int unsigned SHIFT_GAP           = 4;
  localparam int unsigned CAPTURE_GAP_BASE    = 6;

  typedef enum logic {
    MODE_UNLOAD  = 1'b0,
    MODE_COMPARE = 1'b1
  } scan_mode_e;

  // --------------------------------------------------------------------------
  // Memory BIST
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_MEMS            = 4;
  localparam int unsigned MEM_INDEX_WIDTH     = 2;
  localparam int unsigned MAX_ADDR_WIDTH      = 14;
  localparam int unsigned MAX_DATA_WIDTH      = 64;
  localparam int unsigned BIT_INDEX_WIDTH     = 6;
  localparam int unsigned MAX_SPARES          = 2;
  localparam int unsigned NUM_ELEMENTS        = 8;
  localparam int unsigned MAX_OPS             = 6;
  localparam int unsigned OP_COUNT_WIDTH      = 3;
  localparam int unsigned ELEMENT_WIDTH       = 16;
  localparam int unsigned ELEMENT_DOWN        = 15;
  localparam int unsigned ELEMENT_COUNT_LSB   = 12;
  localparam int unsigned OP_WIDTH            = 2;
  localparam int unsigned OP_WRITE            = 1;
  localparam int unsigned OP_INVERSE          = 0;
  localparam int unsigned MEM_FAIL_COUNT_WIDTH = 16;
  localparam int unsigned RESULT_WIDTH        = 4;

  typedef enum logic [1:0] {
    BG_SOLID        = 2'd0,
    BG_CHECKERBOARD = 2'd1,
    BG_ROW_STRIPE   = 2'd2,
    BG_COL_STRIPE   = 2'd3
  } background_e;

  typedef enum logic [RESULT_WIDTH-1:0] {
    RESULT_NOT_RUN           = 4'd0,
    RESULT_GOOD              = 4'd1,
    RESULT_FAIL              = 4'd2,
    RESULT_REPAIRED          = 4'd3,
    RESULT_UNREPAIRABLE      = 4'd4,
    RESULT_FAIL_AFTER_REPAIR = 4'd5
  } mem_result_e;

  // March C-: {w0} up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) {r0}
  localparam logic [NUM_ELEMENTS*ELEMENT_WIDTH-1:0] MARCH_RESET = {
    16'h0000, 16'h0000, 16'h1000, 16'hA009,
    16'hA00C, 16'h2009, 16'h200C, 16'h1002
  };

  // --------------------------------------------------------------------------
  // Register word addresses
  // --------------------------------------------------------------------------
  localparam logic [REG_ADDR_WIDTH-1:0] REG_ID                 = 7'h00;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_CONFIG             = 7'h01;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_STATUS             = 7'h02;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_COMMAND            = 7'h03;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_SCAN_CTRL          = 7'h04;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_SCAN_PACKETS       = 7'h05;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_SCAN_FAILS         = 7'h06;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_SCAN_FIRST_FAIL    = 7'h07;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_SCAN_FAIL_CHANNELS = 7'h08;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MBIST_CTRL         = 7'h09;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MBIST_RESULT       = 7'h0A;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MBIST_FIRST        = 7'h0B;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MBIST_FIRST_BITS0  = 7'h0C;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MBIST_FIRST_BITS1  = 7'h0D;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MBIST_FAILS0       = 7'h0E;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MBIST_FAILS1       = 7'h0F;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_MARCH0             = 7'h10;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_REPAIR_BASE        = 7'h18;

  // --------------------------------------------------------------------------
  // Register fields
  // --------------------------------------------------------------------------
  // ID: block code "SN" above the release, major and minor
  localparam logic [23:0] ID_BLOCK = 24'h00534E;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd0;
  localparam logic [REG_DATA_WIDTH-1:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};

  // STATUS
  localparam int unsigned ST_SCAN_READY   = 0;
  localparam int unsigned ST_BIST_ACTIVE  = 1;
  localparam int unsigned ST_BUSY         = 2;
  localparam int unsigned ST_BIST_PASS    = 3;
  localparam int unsigned ST_BIST_FAIL    = 4;
  localparam int unsigned ST_BIST_DONE    = 8;
  localparam int unsigned ST_SCAN_FAIL    = 9;
  localparam int unsigned ST_OVERRUN      = 10;
  localparam int unsigned ST_OVERFLOW     = 11;
  localparam int unsigned ST_REPAIR_STRAY = 12;

  // COMMAND
  localparam int unsigned CMD_BIST_START = 0;
  localparam int unsigned CMD_ABORT      = 1;
  localparam int unsigned CMD_APPLY      = 2;

  // SCAN_CTRL
  localparam int unsigned SC_ENABLE       = 0;
  localparam int unsigned SC_MODE         = 1;
  localparam int unsigned SC_SETTLE_LSB   = 2;
  localparam int unsigned SC_WORDS_LSB    = 5;
  localparam int unsigned SC_OFFSET_LSB   = 11;

  // MBIST_CTRL
  localparam int unsigned MC_SELECT_LSB     = 0;
  localparam int unsigned MC_BACKGROUND_LSB = 4;
  localparam int unsigned MC_REPAIR_EN      = 6;

  // MBIST_FIRST
  localparam int unsigned MF_VALID    = 0;
  localparam int unsigned MF_MEM_LSB  = 1;
  localparam int unsigned MF_ADDR_LSB = 4;

  // REPAIR_ROWS and REPAIR_COLS entries
  localparam int unsigned ROW_ENTRY_WIDTH = 16;
  localparam int unsigned ROW_ENABLE      = 15;
  localparam int unsigned COL_ENTRY_WIDTH = 8;
  localparam int unsigned COL_ENABLE      = 7;

  // verilog_format: on

endpackage
