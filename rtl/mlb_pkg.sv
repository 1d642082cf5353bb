// ============================================================================
// mlb_pkg.sv : shared widths, opcodes, offsets and codes
// ============================================================================

package mlb_pkg;

  // Constant tables keep their column alignment.
  // verilog_format: off

  // --------------------------------------------------------------------------
  // Datapath widths
  // --------------------------------------------------------------------------
  localparam int unsigned LFSR_WIDTH          = 32;
  localparam int unsigned MISR_WIDTH          = 32;
  localparam int unsigned DATA_WIDTH          = 32;
  localparam int unsigned ADDR_WIDTH          = 8;
  localparam int unsigned WORD_ADDR_WIDTH     = 6;
  localparam int unsigned SHIFT_COUNT_WIDTH   = 11;
  localparam int unsigned PATTERN_COUNT_WIDTH = 16;
  localparam int unsigned WINDOW_INDEX_WIDTH  = 4;
  localparam int unsigned WINDOW_COUNT_WIDTH  = 5;
  localparam int unsigned NUM_WINDOWS_MAX     = 16;
  localparam int unsigned SETTLE_WIDTH        = 3;
  localparam int unsigned SETTLE_MIN          = 1;
  localparam int unsigned SETTLE_MAX          = 6;
  localparam int unsigned SETTLE_RESET        = 2;
  localparam int unsigned NUM_GROUPS          = 8;
  localparam int unsigned WEIGHT_WIDTH        = 2 * NUM_GROUPS;
  localparam int unsigned EDT_CHANNELS        = 4;
  localparam int unsigned PAR_WIDTH           = 8;
  localparam int unsigned STATUS_CODE_WIDTH   = 4;
  localparam int unsigned SHIFT_PERIOD        = 4;

  // --------------------------------------------------------------------------
  // Polynomials, low 32 coefficients (x^32 implied)
  // --------------------------------------------------------------------------
  // x^32 + x^22 + x^2 + x + 1
  localparam logic [LFSR_WIDTH-1:0] PRPG_POLY = 32'h0040_0007;
  // x^32 + x^7 + x^6 + x^2 + 1
  localparam logic [MISR_WIDTH-1:0] MISR_POLY = 32'h0000_00C5;

  // EDT channel injection stages
  localparam int unsigned EDT_INJECT_STAGE [EDT_CHANNELS] = '{0, 8, 16, 24};

  // --------------------------------------------------------------------------
  // Weight codes, per chain group
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WEIGHT_HALF          = 2'd0,
    WEIGHT_QUARTER       = 2'd1,
    WEIGHT_THREE_QUARTER = 2'd2,
    WEIGHT_EIGHTH        = 2'd3
  } weight_e;

  // --------------------------------------------------------------------------
  // Wrapper instruction register
  // --------------------------------------------------------------------------
  localparam int unsigned WIR_WIDTH = 4;
  localparam logic [WIR_WIDTH-1:0] WIR_CAPTURE_VALUE = 4'b0001;

  typedef enum logic [WIR_WIDTH-1:0] {
    WIR_BYPASS          = 4'h0,
    WIR_PRELOAD         = 4'h1,
    WIR_EXTEST_IN       = 4'h2,
    WIR_EXTEST_IN_PAR   = 4'h3,
    WIR_EXTEST_OUT      = 4'h4,
    WIR_EXTEST_OUT_PAR  = 4'h5,
    WIR_REG_ACCESS      = 4'h8,
    WIR_ISOLATE_BYPASS  = 4'h9
  } wir_opcode_e;

  // --------------------------------------------------------------------------
  // 1500 register-access frame
  // --------------------------------------------------------------------------
  localparam int unsigned RACC_WIDTH      = 1 + WORD_ADDR_WIDTH + DATA_WIDTH;
  localparam int unsigned RACC_DATA_LSB   = 0;
  localparam int unsigned RACC_ADDR_LSB   = DATA_WIDTH;
  localparam int unsigned RACC_WRITE_BIT  = DATA_WIDTH + WORD_ADDR_WIDTH;
  localparam int unsigned RACC_BUSY_BIT   = DATA_WIDTH;
  localparam int unsigned RACC_DONE_BIT   = DATA_WIDTH + 1;
  localparam int unsigned RACC_ERROR_BIT  = DATA_WIDTH + 2;
  localparam int unsigned RACC_OVERRUN_BIT = DATA_WIDTH + 3;

  // --------------------------------------------------------------------------
  // Register offsets (byte addresses)
  // --------------------------------------------------------------------------
  localparam logic [ADDR_WIDTH-1:0] REG_ID              = 8'h00;
  localparam logic [ADDR_WIDTH-1:0] REG_CONFIG          = 8'h04;
  localparam logic [ADDR_WIDTH-1:0] REG_CTRL            = 8'h08;
  localparam logic [ADDR_WIDTH-1:0] REG_CMD             = 8'h0C;
  localparam logic [ADDR_WIDTH-1:0] REG_STATUS          = 8'h10;
  localparam logic [ADDR_WIDTH-1:0] REG_IRQ_EN          = 8'h14;
  localparam logic [ADDR_WIDTH-1:0] REG_SEED            = 8'h18;
  localparam logic [ADDR_WIDTH-1:0] REG_CHAIN_LENGTH    = 8'h1C;
  localparam logic [ADDR_WIDTH-1:0] REG_WINDOW_COUNT    = 8'h20;
  localparam logic [ADDR_WIDTH-1:0] REG_WINDOW_PATTERNS = 8'h24;
  localparam logic [ADDR_WIDTH-1:0] REG_SE_SETTLE       = 8'h28;
  localparam logic [ADDR_WIDTH-1:0] REG_WEIGHT          = 8'h2C;
  localparam logic [ADDR_WIDTH-1:0] REG_MASK_NEXT0      = 8'h30;
  localparam logic [ADDR_WIDTH-1:0] REG_MASK_NEXT1      = 8'h34;
  localparam logic [ADDR_WIDTH-1:0] REG_SIG_DATA        = 8'h38;
  localparam logic [ADDR_WIDTH-1:0] REG_EXPECTED        = 8'h3C;
  localparam logic [ADDR_WIDTH-1:0] REG_FAIL_INFO       = 8'h40;
  localparam logic [ADDR_WIDTH-1:0] REG_MISR            = 8'h44;

  // ID: block code "MLB" above the release, major and minor
  localparam logic [23:0] ID_BLOCK = 24'h4D4C42;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd0;
  localparam logic [DATA_WIDTH-1:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};

  // CTRL fields
  localparam int unsigned CTRL_RELOAD_BIT = 0;
  localparam int unsigned CTRL_MODE_BIT   = 1;

  // CMD fields
  localparam int unsigned CMD_START_BIT = 0;
  localparam int unsigned CMD_ABORT_BIT = 1;
  localparam int unsigned CMD_ARM_BIT   = 2;

  // STATUS fields
  localparam int unsigned STATUS_BUSY_BIT      = 0;
  localparam int unsigned STATUS_DONE_BIT      = 1;
  localparam int unsigned STATUS_RELOADED_BIT  = 2;
  localparam int unsigned STATUS_ARMED_BIT     = 3;
  localparam int unsigned STATUS_PASS_BIT      = 4;
  localparam int unsigned STATUS_FAIL_BIT      = 5;
  localparam int unsigned STATUS_EXTEST_IN_BIT = 6;
  localparam int unsigned STATUS_ISOLATE_BIT   = 7;
  localparam int unsigned STATUS_CODE_LSB      = 8;

  // IRQ_EN fields
  localparam int unsigned IRQ_DONE_BIT     = 0;
  localparam int unsigned IRQ_RELOADED_BIT = 1;

  // FAIL_INFO fields
  localparam int unsigned FAIL_MAP_LSB   = 0;
  localparam int unsigned FIRST_FAIL_LSB = 16;

  // --------------------------------------------------------------------------
  // Run status codes
  // --------------------------------------------------------------------------
  typedef enum logic [STATUS_CODE_WIDTH-1:0] {
    CODE_NONE                = 4'd0,
    CODE_PASS                = 4'd1,
    CODE_FAIL                = 4'd2,
    CODE_ABORTED             = 4'd3,
    CODE_ERR_ZERO_SEED       = 4'd4,
    CODE_ERR_CHAIN_LENGTH    = 4'd5,
    CODE_ERR_WINDOW_COUNT    = 4'd6,
    CODE_ERR_WINDOW_PATTERNS = 4'd7,
    CODE_ERR_SETTLE          = 4'd8,
    CODE_ERR_MODE            = 4'd9
  } status_code_e;

  // CTRL.MODE values
  typedef enum logic {
    MODE_LBIST = 1'b0,
    MODE_EDT   = 1'b1
  } run_mode_e;

  // verilog_format: on

endpackage
