// ============================================================================
// mlb_regs.sv : APB register file, commands and status
// ============================================================================

module mlb_regs
  import mlb_pkg::*;
#(
  parameter int unsigned NUM_CHAINS       = 32,
  parameter int unsigned MAX_CHAIN_LENGTH = 1024,
  parameter bit          PAR_PORT_EN      = 1'b1,
  parameter bit          WINDOW_SIG_EN    = 1'b1,
  parameter bit          EDT_EN           = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // APB4
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [ADDR_WIDTH-1:0] paddr,
  input  logic [DATA_WIDTH-1:0] pwdata,
  input  logic [           3:0] pstrb,
  // PPROT is ignored, every access is treated alike
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [           2:0] pprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                  pready,
  output logic [DATA_WIDTH-1:0] prdata,
  output logic                  pslverr,
  output logic                  irq,

  // core acknowledges, asynchronous
  input logic quiesce_ack,
  input logic core_reset_ack,

  mlb_reg_if.regs  regs,
  mlb_dp_if.regs   dp,
  mlb_racc_if.regs racc,
  mlb_wrap_if.mon  wrap
);

  // ==========================================================================
  // Map
  // ==========================================================================
  localparam int unsigned NUM_WORDS = 18;
  localparam int unsigned STRB_WIDTH = DATA_WIDTH / 8;

  localparam int unsigned WORD_ID = int'(REG_ID[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_CONFIG = int'(REG_CONFIG[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_CTRL = int'(REG_CTRL[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_CMD = int'(REG_CMD[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_STATUS = int'(REG_STATUS[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_IRQ_EN = int'(REG_IRQ_EN[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_SEED = int'(REG_SEED[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_CHAIN_LENGTH = int'(REG_CHAIN_LENGTH[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_WINDOW_COUNT = int'(REG_WINDOW_COUNT[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_WINDOW_PATTERNS = int'(REG_WINDOW_PATTERNS[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_SE_SETTLE = int'(REG_SE_SETTLE[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_WEIGHT = int'(REG_WEIGHT[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_MASK_NEXT0 = int'(REG_MASK_NEXT0[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_MASK_NEXT1 = int'(REG_MASK_NEXT1[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_SIG_DATA = int'(REG_SIG_DATA[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_EXPECTED = int'(REG_EXPECTED[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_FAIL_INFO = int'(REG_FAIL_INFO[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_MISR = int'(REG_MISR[ADDR_WIDTH-1:2]);

  localparam bit MASK_HIGH_EN = NUM_CHAINS > DATA_WIDTH;
  localparam int unsigned MASK_LOW_WIDTH = MASK_HIGH_EN ? DATA_WIDTH : NUM_CHAINS;
  localparam int unsigned MASK_HIGH_WIDTH = MASK_HIGH_EN ? NUM_CHAINS - DATA_WIDTH : 1;

  localparam logic [NUM_WORDS-1:0] WORD_ABSENT =
      (NUM_WORDS'(!MASK_HIGH_EN) << WORD_MASK_NEXT1)
    | (NUM_WORDS'(!WINDOW_SIG_EN) << WORD_SIG_DATA)
    | (NUM_WORDS'(WINDOW_SIG_EN) << WORD_EXPECTED);

  localparam logic [DATA_WIDTH-1:0] CONFIG_VALUE = {
    5'd0,
    EDT_EN,
    WINDOW_SIG_EN,
    PAR_PORT_EN,
    5'd0,
    SHIFT_COUNT_WIDTH'(MAX_CHAIN_LENGTH),
    1'b0,
    7'(NUM_CHAINS)
  };

  localparam int unsigned COMMAND_WIDTH = CMD_ARM_BIT + 1;

  localparam logic [COMMAND_WIDTH-1:0] COMMAND_START = COMMAND_WIDTH'(1 << CMD_START_BIT);
  localparam logic [COMMAND_WIDTH-1:0] COMMAND_ABORT = COMMAND_WIDTH'(1 << CMD_ABORT_BIT);
  localparam logic [COMMAND_WIDTH-1:0] COMMAND_ARM = COMMAND_WIDTH'(1 << CMD_ARM_BIT);

  localparam logic [SHIFT_COUNT_WIDTH-1:0] LENGTH_RESET = SHIFT_COUNT_WIDTH'(MAX_CHAIN_LENGTH);
  localparam logic [WINDOW_COUNT_WIDTH-1:0] WINDOWS_RESET = 1;
  localparam logic [PATTERN_COUNT_WIDTH-1:0] PATTERNS_RESET = 1;
  localparam logic [SETTLE_WIDTH-1:0] SETTLE_INITIAL = SETTLE_WIDTH'(SETTLE_RESET);

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  logic isolate_sync;

  mlb_sync u_sync_quiesce_ack (
    .clk    (clk),
    .rst_n  (rst_n),
    .async_i(quiesce_ack),
    .sync_o (regs.quiesce_ack)
  );

  // Not reset, because core_reset_req rises in reset only once this
  // synchronizer has passed the acknowledge low.
  mlb_sync u_sync_core_reset_ack (
    .clk    (clk),
    .rst_n  (1'b1),
    .async_i(core_reset_ack),
    .sync_o (regs.core_reset_ack)
  );

  mlb_sync u_sync_isolate (
    .clk    (clk),
    .rst_n  (rst_n),
    .async_i(wrap.safe),
    .sync_o (isolate_sync)
  );

  // ==========================================================================
  // Access port shared by APB and the 1500 register access
  // ==========================================================================
  logic                       ready;
  logic                       apb_phase;
  logic                       apb_access;
  logic                       racc_execute;
  logic                       access;
  logic                       access_write;
  logic [WORD_ADDR_WIDTH-1:0] access_word;
  logic [     DATA_WIDTH-1:0] access_wdata;
  logic                       access_aligned;
  logic                       access_strobe_bad;
  logic                       access_error;
  logic [     DATA_WIDTH-1:0] read_data;

  // PREADY is cleared in the same cycle as rst_n, so no transfer completes
  // while the sequencer and the ring are in reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  assign pready            = ready & rst_n;
  assign apb_phase         = psel & penable;
  assign apb_access        = apb_phase & pready;
  assign access            = apb_access | racc_execute;

  assign access_write      = apb_phase ? pwrite : racc.write;
  assign access_word       = apb_phase ? paddr[ADDR_WIDTH-1:2] : racc.addr;
  assign access_wdata      = apb_phase ? pwdata : racc.wdata;
  assign access_aligned    = !apb_phase | (paddr[1:0] == 2'b00);
  assign access_strobe_bad = apb_phase & (pstrb != {STRB_WIDTH{1'b1}});

  mlb_regs_racc u_racc (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_phase   (apb_phase),
    .read_data   (read_data),
    .access_error(access_error),
    .execute     (racc_execute),
    .racc        (racc)
  );

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic [NUM_WORDS-1:0] word_hit;
  logic                 mapped;

  always_comb begin
    for (int i = 0; i < NUM_WORDS; i++) begin
      word_hit[i] = access_aligned & !WORD_ABSENT[i] & (access_word == WORD_ADDR_WIDTH'(i));
    end
  end

  assign mapped = |word_hit;

  // ==========================================================================
  // Refusal rules
  // ==========================================================================
  logic [COMMAND_WIDTH-1:0] command;
  logic                     command_start;
  logic                     command_abort;
  logic                     command_arm;
  logic                     command_multiple;
  logic                     arm_refused;
  logic                     command_refused;
  logic                     config_hit;
  logic                     set_hit;
  logic                     write_refused;
  logic                     write_enable;
  logic                     read_enable;
  logic                     ctrl_reload;
  logic                     ctrl_mode;

  assign command = access_wdata[CMD_ARM_BIT:CMD_START_BIT];
  assign command_start = command == COMMAND_START;
  assign command_abort = command == COMMAND_ABORT;
  assign command_arm = command == COMMAND_ARM;
  assign command_multiple = (command[0] & command[1])
                          | (command[0] & command[2])
                          | (command[1] & command[2]);

  assign arm_refused = regs.idle | !ctrl_reload | (regs.set_held & !regs.armed);
  assign command_refused = command_multiple
                         | (command_start & !regs.idle)
                         | (command_arm & arm_refused);

  assign config_hit = word_hit[WORD_CTRL]
                    | word_hit[WORD_CHAIN_LENGTH]
                    | word_hit[WORD_WINDOW_COUNT]
                    | word_hit[WORD_WINDOW_PATTERNS]
                    | word_hit[WORD_SE_SETTLE]
                    | word_hit[WORD_WEIGHT]
                    | word_hit[WORD_EXPECTED];

  assign set_hit = word_hit[WORD_SEED] | word_hit[WORD_MASK_NEXT0] | word_hit[WORD_MASK_NEXT1];

  assign write_refused = access_strobe_bad
                       | (config_hit & !regs.idle)
                       | (set_hit & regs.set_held)
                       | (word_hit[WORD_CMD] & command_refused);

  assign access_error = !mapped
                      | (access_write & write_refused)
                      | (word_hit[WORD_SIG_DATA] & !regs.idle);

  assign write_enable = access & access_write & !access_error;
  assign read_enable = access & !access_write & !access_error;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  logic [                    1:0] irq_enable;
  logic [                    1:0] irq_enable_next;
  logic [         LFSR_WIDTH-1:0] seed;
  logic [  SHIFT_COUNT_WIDTH-1:0] chain_length;
  logic [ WINDOW_COUNT_WIDTH-1:0] window_count;
  logic [PATTERN_COUNT_WIDTH-1:0] window_patterns;
  logic [       SETTLE_WIDTH-1:0] settle;
  logic [       WEIGHT_WIDTH-1:0] weight;
  logic [     MASK_LOW_WIDTH-1:0] mask_low;
  logic [    MASK_HIGH_WIDTH-1:0] mask_high;
  logic [         MISR_WIDTH-1:0] expected;

  assign irq_enable_next = (write_enable & word_hit[WORD_IRQ_EN])
                         ? access_wdata[IRQ_RELOADED_BIT:IRQ_DONE_BIT] : irq_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reload     <= 1'b0;
      ctrl_mode       <= 1'b0;
      irq_enable      <= '0;
      seed            <= '0;
      chain_length    <= LENGTH_RESET;
      window_count    <= WINDOWS_RESET;
      window_patterns <= PATTERNS_RESET;
      settle          <= SETTLE_INITIAL;
      weight          <= '0;
      mask_low        <= '0;
    end else begin
      if (write_enable & word_hit[WORD_CTRL]) begin
        ctrl_reload <= access_wdata[CTRL_RELOAD_BIT];
        ctrl_mode   <= access_wdata[CTRL_MODE_BIT];
      end
      irq_enable <= irq_enable_next;
      if (write_enable & word_hit[WORD_SEED]) begin
        seed <= access_wdata[LFSR_WIDTH-1:0];
      end
      if (write_enable & word_hit[WORD_CHAIN_LENGTH]) begin
        chain_length <= access_wdata[SHIFT_COUNT_WIDTH-1:0];
      end
      if (write_enable & word_hit[WORD_WINDOW_COUNT]) begin
        window_count <= access_wdata[WINDOW_COUNT_WIDTH-1:0];
      end
      if (write_enable & word_hit[WORD_WINDOW_PATTERNS]) begin
        window_patterns <= access_wdata[PATTERN_COUNT_WIDTH-1:0];
      end
      if (write_enable & word_hit[WORD_SE_SETTLE]) begin
        settle <= access_wdata[SETTLE_WIDTH-1:0];
      end
      if (write_enable & word_hit[WORD_WEIGHT]) begin
        weight <= access_wdata[WEIGHT_WIDTH-1:0];
      end
      if (write_enable & word_hit[WORD_MASK_NEXT0]) begin
        mask_low <= access_wdata[MASK_LOW_WIDTH-1:0];
      end
    end
  end

  // upper mask word, 64-chain builds only
  if (MASK_HIGH_EN) begin : g_mask_high
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mask_high <= '0;
      end else if (write_enable & word_hit[WORD_MASK_NEXT1]) begin
        mask_high <= access_wdata[MASK_HIGH_WIDTH-1:0];
      end
    end

    assign dp.mask_next = {mask_high, mask_low};
  end else begin : g_no_mask_high
    assign mask_high    = '0;
    assign dp.mask_next = mask_low;
  end

  // stored expected signature, builds without the ring only
  if (!WINDOW_SIG_EN) begin : g_expected
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expected <= '0;
      end else if (write_enable & word_hit[WORD_EXPECTED]) begin
        expected <= access_wdata;
      end
    end
  end else begin : g_no_expected
    assign expected = '0;
  end

  assign regs.chain_length    = chain_length;
  assign regs.window_count    = window_count;
  assign regs.window_patterns = window_patterns;
  assign regs.settle          = settle;
  assign regs.reload          = ctrl_reload;
  assign regs.mode            = ctrl_mode;
  assign regs.expected        = expected;
  assign dp.seed              = seed;
  assign dp.weight            = weight;

  // ==========================================================================
  // Commands and ring access
  // ==========================================================================
  logic command_write;
  logic sig_data_enable;

  assign command_write   = write_enable & word_hit[WORD_CMD];

  assign regs.start      = command_write & command_start;
  assign regs.abort      = command_write & command_abort;
  assign regs.arm        = command_write & command_arm & !regs.armed;

  assign sig_data_enable = WINDOW_SIG_EN & word_hit[WORD_SIG_DATA];

  assign regs.ring_push  = write_enable & sig_data_enable;
  assign regs.ring_pop   = read_enable & sig_data_enable;
  assign regs.ring_wdata = WINDOW_SIG_EN ? access_wdata : '0;

  // ==========================================================================
  // Status and interrupt
  // ==========================================================================
  logic status_write;
  logic clear_done;
  logic clear_reloaded;
  logic status_done;
  logic status_reloaded;
  logic status_done_next;
  logic status_reloaded_next;

  assign status_write         = write_enable & word_hit[WORD_STATUS];

  assign clear_done           = status_write & access_wdata[STATUS_DONE_BIT];
  assign clear_reloaded       = status_write & access_wdata[STATUS_RELOADED_BIT];

  // an event in the same cycle as the clearing write wins
  assign status_done_next     = regs.done_event | (status_done & !clear_done);
  assign status_reloaded_next = regs.reload_event | (status_reloaded & !clear_reloaded);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_done     <= 1'b0;
      status_reloaded <= 1'b0;
      irq             <= 1'b0;
    end else begin
      status_done <= status_done_next;
      status_reloaded <= status_reloaded_next;
      irq             <= (status_done_next & irq_enable_next[IRQ_DONE_BIT])
                       | (status_reloaded_next & irq_enable_next[IRQ_RELOADED_BIT]);
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================
  logic [DATA_WIDTH-1:0] read_word   [NUM_WORDS];
  logic [ NUM_WORDS-1:0] read_select;

  always_comb begin
    for (int i = 0; i < NUM_WORDS; i++) begin
      read_word[i] = '0;
    end

    read_word[WORD_ID]                                            = ID_VALUE;
    read_word[WORD_CONFIG]                                        = CONFIG_VALUE;
    read_word[WORD_CTRL][CTRL_RELOAD_BIT]                         = ctrl_reload;
    read_word[WORD_CTRL][CTRL_MODE_BIT]                           = ctrl_mode;
    read_word[WORD_STATUS][STATUS_BUSY_BIT]                       = !regs.idle;
    read_word[WORD_STATUS][STATUS_DONE_BIT]                       = status_done;
    read_word[WORD_STATUS][STATUS_RELOADED_BIT]                   = status_reloaded;
    read_word[WORD_STATUS][STATUS_ARMED_BIT]                      = regs.armed;
    read_word[WORD_STATUS][STATUS_PASS_BIT]                       = regs.pass;
    read_word[WORD_STATUS][STATUS_FAIL_BIT]                       = regs.fail;
    read_word[WORD_STATUS][STATUS_EXTEST_IN_BIT]                  = regs.extest_in;
    read_word[WORD_STATUS][STATUS_ISOLATE_BIT]                    = isolate_sync;
    read_word[WORD_STATUS][STATUS_CODE_LSB+:STATUS_CODE_WIDTH]    = regs.code;
    read_word[WORD_IRQ_EN][IRQ_RELOADED_BIT:IRQ_DONE_BIT]         = irq_enable;
    read_word[WORD_SEED]                                          = seed;
    read_word[WORD_CHAIN_LENGTH][SHIFT_COUNT_WIDTH-1:0]           = chain_length;
    read_word[WORD_WINDOW_COUNT][WINDOW_COUNT_WIDTH-1:0]          = window_count;
    read_word[WORD_WINDOW_PATTERNS][PATTERN_COUNT_WIDTH-1:0]      = window_patterns;
    read_word[WORD_SE_SETTLE][SETTLE_WIDTH-1:0]                   = settle;
    read_word[WORD_WEIGHT][WEIGHT_WIDTH-1:0]                      = weight;
    read_word[WORD_MASK_NEXT0][MASK_LOW_WIDTH-1:0]                = mask_low;
    read_word[WORD_MASK_NEXT1][MASK_HIGH_WIDTH-1:0]               = mask_high;
    read_word[WORD_SIG_DATA]                                      = regs.ring_head;
    read_word[WORD_EXPECTED]                                      = expected;
    read_word[WORD_FAIL_INFO][FAIL_MAP_LSB+:NUM_WINDOWS_MAX]      = regs.fail_map;
    read_word[WORD_FAIL_INFO][FIRST_FAIL_LSB+:WINDOW_INDEX_WIDTH] = regs.first_fail;
    read_word[WORD_MISR]                                          = dp.misr;
  end

  // A refused SIG_DATA read returns zero rather than the ring head.
  always_comb begin
    read_select                = word_hit;
    read_select[WORD_SIG_DATA] = word_hit[WORD_SIG_DATA] & regs.idle;
  end

  // AND-OR of decoded selects, to keep the PADDR to PRDATA path shallow
  always_comb begin
    read_data = '0;
    for (int i = 0; i < NUM_WORDS; i++) begin
      read_data |= read_word[i] & {DATA_WIDTH{read_select[i]}};
    end
  end

  assign prdata  = read_data;
  assign pslverr = apb_access & access_error;

endmodule
