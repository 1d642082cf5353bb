// ============================================================================
// mlb_ls_pkg.sv : lockstep subsystem widths, fields and codes
// ============================================================================

package mlb_ls_pkg;

  // Constant tables keep their column alignment.
  // verilog_format: off

  // --------------------------------------------------------------------------
  // APB and identification
  // --------------------------------------------------------------------------
  localparam int unsigned ADDR_WIDTH   = 8;
  localparam int unsigned DATA_WIDTH   = 32;
  localparam int unsigned STRB_WIDTH   = DATA_WIDTH / 8;
  localparam logic [DATA_WIDTH-1:0] ID_VALUE = 32'h4D4C_5301;

  // register byte addresses
  localparam logic [ADDR_WIDTH-1:0] REG_ID               = 8'h00;
  localparam logic [ADDR_WIDTH-1:0] REG_CONFIG           = 8'h04;
  localparam logic [ADDR_WIDTH-1:0] REG_CTRL             = 8'h08;
  localparam logic [ADDR_WIDTH-1:0] REG_CKPT_INTERVAL    = 8'h0C;
  localparam logic [ADDR_WIDTH-1:0] REG_QUIESCE_TIMEOUT  = 8'h10;
  localparam logic [ADDR_WIDTH-1:0] REG_RECOVERY_TIMEOUT = 8'h14;
  localparam logic [ADDR_WIDTH-1:0] REG_COMMAND          = 8'h18;
  localparam logic [ADDR_WIDTH-1:0] REG_STATUS           = 8'h1C;
  localparam logic [ADDR_WIDTH-1:0] REG_EVENTS           = 8'h20;
  localparam logic [ADDR_WIDTH-1:0] REG_FIRST_MISMATCH   = 8'h24;
  localparam logic [ADDR_WIDTH-1:0] REG_SELFTEST_RESULT  = 8'h28;
  localparam logic [ADDR_WIDTH-1:0] REG_CKPT_COUNT       = 8'h2C;
  localparam logic [ADDR_WIDTH-1:0] REG_ROLLBACK_COUNT   = 8'h30;
  localparam logic [ADDR_WIDTH-1:0] REG_MISMATCH_COUNT   = 8'h34;

  // --------------------------------------------------------------------------
  // Register fields
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_GROUPS        = 16;
  localparam int unsigned GROUP_WIDTH       = 4;
  localparam int unsigned LIMIT_WIDTH       = 4;
  localparam int unsigned INTERVAL_WIDTH    = 24;
  localparam int unsigned TIMEOUT_WIDTH     = 16;
  localparam int unsigned COUNT_WIDTH       = 16;
  localparam int unsigned ROLLBACKS_WIDTH   = 4;
  localparam logic [LIMIT_WIDTH-1:0]   LIMIT_RESET   = 4'd1;
  localparam logic [TIMEOUT_WIDTH-1:0] TIMEOUT_RESET = 16'h03FF;

  // CTRL
  localparam int unsigned CTRL_LIMIT_LSB    = 0;
  localparam int unsigned CTRL_IRQ_LSB      = 8;

  // COMMAND
  localparam int unsigned CMD_CKPT          = 0;
  localparam int unsigned CMD_SELFTEST      = 1;
  localparam int unsigned CMD_INJECT        = 2;
  localparam int unsigned CMD_CLEAR         = 3;
  localparam int unsigned CMD_BITS          = 4;
  localparam int unsigned CMD_GROUP_LSB     = 8;

  // STATUS
  localparam int unsigned STATUS_STATE_LSB  = 0;
  localparam int unsigned STATUS_VALID      = 4;
  localparam int unsigned STATUS_CURRENT    = 5;
  localparam int unsigned STATUS_CAUSE_LSB  = 8;
  localparam int unsigned STATUS_BUSY       = 12;
  localparam int unsigned STATUS_PENDING    = 13;
  localparam int unsigned STATUS_COMPARE_ON = 14;
  localparam int unsigned STATUS_ROLLBACKS_LSB = 16;

  // CONFIG
  localparam int unsigned CONFIG_DELAY_LSB  = 0;
  localparam int unsigned CONFIG_GROUPS_LSB = 4;
  localparam int unsigned CONFIG_CHAINS_LSB = 8;
  localparam int unsigned CONFIG_LENGTH_LSB = 16;
  localparam int unsigned CONFIG_SETTLE_LSB = 28;

  // EVENTS bits, also the IRQ_ENABLE bits
  localparam int unsigned EV_CKPT_DONE      = 0;
  localparam int unsigned EV_CKPT_DIFF      = 1;
  localparam int unsigned EV_CKPT_LATE      = 2;
  localparam int unsigned EV_ROLLBACK_DONE  = 3;
  localparam int unsigned EV_SELFTEST_FAIL  = 4;
  localparam int unsigned EV_FATAL          = 5;
  localparam int unsigned NUM_EVENTS        = 6;

  // --------------------------------------------------------------------------
  // Sequencer states, as read in STATUS.STATE
  // --------------------------------------------------------------------------
  localparam int unsigned STATE_WIDTH = 4;

  typedef enum logic [STATE_WIDTH-1:0] {
    ST_RUN           = 4'd0,
    ST_CKPT_QUIESCE  = 4'd1,
    ST_CKPT_STOP     = 4'd2,
    ST_CKPT_SHIFT    = 4'd3,
    ST_RB_WAIT_LOW   = 4'd4,
    ST_RB_WAIT_HIGH  = 4'd5,
    ST_RB_RESTORE    = 4'd6,
    ST_RB_CORE_RESET = 4'd7,
    ST_RB_RELEASE    = 4'd8,
    ST_FATAL         = 4'd15
  } ls_state_e;

  localparam int unsigned CAUSE_WIDTH = 2;

  typedef enum logic [CAUSE_WIDTH-1:0] {
    CAUSE_NONE    = 2'd0,
    CAUSE_LIMIT   = 2'd1,
    CAUSE_TIMEOUT = 2'd2,
    CAUSE_CRC     = 2'd3
  } fatal_cause_e;

  // cycles of core reset with the run enable in a rollback by core reset
  localparam int unsigned CORE_RESET_CYCLES = 4;

  // --------------------------------------------------------------------------
  // Shift frames and the checkpoint store
  // --------------------------------------------------------------------------
  localparam int unsigned FRAME_CYCLES    = 4;
  localparam int unsigned STORE_WIDTH     = 32;
  localparam int unsigned SETTLE_WIDTH    = 4;
  localparam logic [STORE_WIDTH-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [STORE_WIDTH-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // verilog_format: on

  // store words per bank
  function automatic int unsigned bank_words(int unsigned chains, int unsigned length);
    return (chains * length + STORE_WIDTH - 1) / STORE_WIDTH;
  endfunction

  // word address bits within a bank, at least one for the port width
  function automatic int unsigned bank_addr_bits(int unsigned chains, int unsigned length);
    return (bank_words(chains, length) > 1) ? $clog2(bank_words(chains, length)) : 0;
  endfunction

  // CRC bits taken per clk cycle
  function automatic int unsigned crc_rate(int unsigned chains);
    return (chains >= FRAME_CYCLES) ? chains / FRAME_CYCLES : 1;
  endfunction

  // zero bits that fill the last word of a bank
  function automatic int unsigned pad_bits(int unsigned chains, int unsigned length);
    return bank_words(chains, length) * STORE_WIDTH - chains * length;
  endfunction

  // cycles after the last shift pulse until the result is decided
  function automatic int unsigned post_cycles(int unsigned settle);
    // A restore's last CRC chunk is taken in the second cycle after the
    // last pulse, whatever the chains and their length.
    return (settle > 2) ? settle : 2;
  endfunction

endpackage
