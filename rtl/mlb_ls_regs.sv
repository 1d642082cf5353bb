// ============================================================================
// mlb_ls_regs.sv : lockstep APB registers, commands and interrupt
// ============================================================================

module mlb_ls_regs
  import mlb_ls_pkg::*;
#(
  parameter int unsigned DELAY          = 2,
  parameter int unsigned COMPARE_GROUPS = 8,
  parameter int unsigned NUM_CHAINS     = 8,
  parameter int unsigned CHAIN_LENGTH   = 512,
  parameter int unsigned SE_SETTLE      = 4
) (
  input logic clk,
  input logic rst_n,

  // APB4
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [ADDR_WIDTH-1:0] paddr,
  input  logic [DATA_WIDTH-1:0] pwdata,
  input  logic [STRB_WIDTH-1:0] pstrb,
  input  logic [           2:0] pprot,
  output logic [DATA_WIDTH-1:0] prdata,
  output logic                  pready,
  output logic                  pslverr,
  output logic                  irq,

  mlb_ls_reg_if.regs   regs,
  mlb_ls_cmp_if.regs   cmp,
  mlb_ls_shift_if.regs shift
);

  // ==========================================================================
  // Map
  // ==========================================================================
  localparam bit HAVE_CHAINS = (NUM_CHAINS > 0);

  localparam int unsigned NUM_WORDS = 14;
  localparam int unsigned WORD_WIDTH = ADDR_WIDTH - 2;

  localparam int unsigned WORD_ID = int'(REG_ID[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_CONFIG = int'(REG_CONFIG[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_CTRL = int'(REG_CTRL[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_INTERVAL = int'(REG_CKPT_INTERVAL[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_QUIESCE = int'(REG_QUIESCE_TIMEOUT[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_RECOVERY = int'(REG_RECOVERY_TIMEOUT[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_COMMAND = int'(REG_COMMAND[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_STATUS = int'(REG_STATUS[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_EVENTS = int'(REG_EVENTS[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_FIRST = int'(REG_FIRST_MISMATCH[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_RESULT = int'(REG_SELFTEST_RESULT[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_CKPT_COUNT = int'(REG_CKPT_COUNT[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_ROLLBACK_COUNT = int'(REG_ROLLBACK_COUNT[ADDR_WIDTH-1:2]);
  localparam int unsigned WORD_MISMATCH_COUNT = int'(REG_MISMATCH_COUNT[ADDR_WIDTH-1:2]);

  localparam logic [NUM_WORDS-1:0] READ_ONLY_WORDS =
      (NUM_WORDS'(1) << WORD_ID)
    | (NUM_WORDS'(1) << WORD_CONFIG)
    | (NUM_WORDS'(1) << WORD_STATUS)
    | (NUM_WORDS'(1) << WORD_RESULT)
    | (NUM_WORDS'(1) << WORD_CKPT_COUNT)
    | (NUM_WORDS'(1) << WORD_ROLLBACK_COUNT)
    | (NUM_WORDS'(1) << WORD_MISMATCH_COUNT);

  localparam logic [NUM_WORDS-1:0] CONFIG_WORDS =
      (NUM_WORDS'(1) << WORD_CTRL)
    | (NUM_WORDS'(1) << WORD_INTERVAL)
    | (NUM_WORDS'(1) << WORD_QUIESCE)
    | (NUM_WORDS'(1) << WORD_RECOVERY);

  localparam logic [DATA_WIDTH-1:0] CONFIG_VALUE = {
    4'(SE_SETTLE),
    1'b0,
    11'(CHAIN_LENGTH),
    1'b0,
    7'(NUM_CHAINS),
    4'(COMPARE_GROUPS - 1),
    2'b0,
    2'(DELAY)
  };

  // checkpoint events are fixed at zero without chains
  localparam logic [NUM_EVENTS-1:0] EVENTS_PRESENT = HAVE_CHAINS ? '1 : NUM_EVENTS'(
      (1 << EV_ROLLBACK_DONE) | (1 << EV_SELFTEST_FAIL) | (1 << EV_FATAL)
  );

  // ==========================================================================
  // Access and decode
  // ==========================================================================
  logic                  access;
  logic [ NUM_WORDS-1:0] hit;
  logic                  mapped;
  logic [WORD_WIDTH-1:0] word;

  // No transfer completes while the block is in reset, and the first cycle
  // after it already answers.
  assign pready = rst_n;
  assign access = psel && penable && pready;
  assign word   = paddr[ADDR_WIDTH-1:2];

  always_comb begin
    for (int i = 0; i < NUM_WORDS; i++) begin
      hit[i] = (paddr[1:0] == 2'b00) && (word == WORD_WIDTH'(i));
    end
  end

  assign mapped = |hit;

  // ==========================================================================
  // Refusal rules
  // ==========================================================================
  logic [   CMD_BITS-1:0] command;
  logic [GROUP_WIDTH-1:0] group;
  logic                   group_valid;
  logic                   command_refused;
  logic                   write_refused;
  logic                   refused;
  logic                   write_enable;

  assign command     = pwdata[CMD_BITS-1:0];
  assign group       = pwdata[CMD_GROUP_LSB+:GROUP_WIDTH];
  assign group_valid = ({1'b0, group} < (GROUP_WIDTH + 1)'(COMPARE_GROUPS));

  always_comb begin
    unique case (command)
      CMD_BITS'(1 << CMD_CKPT):     command_refused = !regs.ckpt_allowed;
      CMD_BITS'(1 << CMD_SELFTEST): command_refused = !regs.test_allowed;
      CMD_BITS'(1 << CMD_INJECT):   command_refused = !regs.test_allowed || !group_valid;
      CMD_BITS'(1 << CMD_CLEAR):    command_refused = !regs.clear_allowed;
      default:                      command_refused = 1'b1;
    endcase
  end

  assign write_refused = (pstrb != '1)
                       || (|(hit & READ_ONLY_WORDS))
                       || ((|(hit & CONFIG_WORDS)) && !regs.config_allowed)
                       || (hit[WORD_COMMAND] && command_refused);

  assign refused = !mapped || (pwrite && write_refused);
  assign write_enable = access && pwrite && !refused;
  assign pslverr = access && refused;

  // ==========================================================================
  // Commands
  // ==========================================================================
  logic command_write;

  assign command_write     = write_enable && hit[WORD_COMMAND];

  assign regs.cmd_ckpt     = command_write && command[CMD_CKPT];
  assign regs.cmd_selftest = command_write && command[CMD_SELFTEST];
  assign regs.cmd_inject   = command_write && command[CMD_INJECT];
  assign regs.cmd_clear    = command_write && command[CMD_CLEAR];
  assign regs.cmd_group    = group;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Each register changes only on a taken write, so a gated clock replaces
  // its hold mux. The gates stay open in reset for the synchronous load.
  logic [   LIMIT_WIDTH-1:0] rollback_limit;
  logic [    NUM_EVENTS-1:0] irq_enable;
  logic [INTERVAL_WIDTH-1:0] ckpt_interval;
  logic [ TIMEOUT_WIDTH-1:0] quiesce_timeout;
  logic [ TIMEOUT_WIDTH-1:0] recovery_timeout;
  logic                      ctrl_clk;
  logic                      quiesce_clk;
  logic                      recovery_clk;

  mlb_clock_gate u_ctrl_gate (
    .clk_i   (clk),
    .enable_i((write_enable && hit[WORD_CTRL]) || !rst_n),
    .clk_o   (ctrl_clk)
  );

  always_ff @(posedge ctrl_clk) begin
    if (!rst_n) begin
      rollback_limit <= LIMIT_RESET;
      irq_enable     <= '0;
    end else begin
      rollback_limit <= pwdata[CTRL_LIMIT_LSB+:LIMIT_WIDTH];
      irq_enable     <= pwdata[CTRL_IRQ_LSB+:NUM_EVENTS];
    end
  end

  mlb_clock_gate u_quiesce_gate (
    .clk_i   (clk),
    .enable_i((write_enable && hit[WORD_QUIESCE]) || !rst_n),
    .clk_o   (quiesce_clk)
  );

  always_ff @(posedge quiesce_clk) begin
    quiesce_timeout <= rst_n ? pwdata[TIMEOUT_WIDTH-1:0] : TIMEOUT_RESET;
  end

  mlb_clock_gate u_recovery_gate (
    .clk_i   (clk),
    .enable_i((write_enable && hit[WORD_RECOVERY]) || !rst_n),
    .clk_o   (recovery_clk)
  );

  always_ff @(posedge recovery_clk) begin
    recovery_timeout <= rst_n ? pwdata[TIMEOUT_WIDTH-1:0] : TIMEOUT_RESET;
  end

  if (HAVE_CHAINS) begin : g_interval
    logic interval_clk;

    mlb_clock_gate u_interval_gate (
      .clk_i   (clk),
      .enable_i((write_enable && hit[WORD_INTERVAL]) || !rst_n),
      .clk_o   (interval_clk)
    );

    always_ff @(posedge interval_clk) begin
      ckpt_interval <= rst_n ? pwdata[INTERVAL_WIDTH-1:0] : '0;
    end
  end else begin : g_no_interval
    assign ckpt_interval = '0;
  end

  assign regs.rollback_limit   = rollback_limit;
  assign regs.ckpt_interval    = ckpt_interval;
  assign regs.quiesce_timeout  = quiesce_timeout;
  assign regs.recovery_timeout = recovery_timeout;

  // ==========================================================================
  // Events and interrupt
  // ==========================================================================
  logic [    NUM_EVENTS-1:0] events;
  logic [    NUM_EVENTS-1:0] events_set;
  logic [    NUM_EVENTS-1:0] events_clear;
  logic [COMPARE_GROUPS-1:0] first_mismatch;
  logic [COMPARE_GROUPS-1:0] first_kept;

  always_comb begin
    events_set                   = '0;
    events_set[EV_CKPT_DONE]     = regs.ev_ckpt_done;
    events_set[EV_CKPT_DIFF]     = regs.ev_ckpt_diff;
    events_set[EV_CKPT_LATE]     = regs.ev_ckpt_late;
    events_set[EV_ROLLBACK_DONE] = regs.ev_rollback_done;
    events_set[EV_SELFTEST_FAIL] = cmp.selftest_done && cmp.selftest_fail;
    events_set[EV_FATAL]         = regs.ev_fatal;
  end

  assign events_clear = (write_enable && hit[WORD_EVENTS]) ? pwdata[NUM_EVENTS-1:0] : '0;

  // a set in the cycle of the clearing write wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= ((events & ~events_clear) | events_set) & EVENTS_PRESENT;
    end
  end

  // The events clear one edge after the block enters reset, so irq is
  // gated to be low in every reset cycle.
  assign irq = rst_n && (|(events & irq_enable));

  // A clearing write takes effect before the load, so a mismatch event in
  // the cycle of the write that empties the register is kept.
  assign first_kept = first_mismatch & ~((write_enable && hit[WORD_FIRST])
                                         ? pwdata[COMPARE_GROUPS-1:0] : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_mismatch <= '0;
    end else if (regs.ev_mismatch && (first_kept == '0)) begin
      first_mismatch <= cmp.groups;
    end else begin
      first_mismatch <= first_kept;
    end
  end

  // ==========================================================================
  // Counts
  // ==========================================================================
  localparam int unsigned NUM_COUNTS = 3;
  localparam int unsigned COUNT_CKPT = 0;
  localparam int unsigned COUNT_ROLLBACK = 1;
  localparam int unsigned COUNT_MISMATCH = 2;

  logic [NUM_COUNTS-1:0]                  count_event;
  logic [NUM_COUNTS-1:0][COUNT_WIDTH-1:0] counts;

  assign count_event[COUNT_CKPT]     = regs.ev_ckpt_done;
  assign count_event[COUNT_ROLLBACK] = regs.ev_rollback_done;
  assign count_event[COUNT_MISMATCH] = regs.ev_mismatch;

  for (genvar k = 0; k < NUM_COUNTS; k++) begin : g_count
    if (HAVE_CHAINS || k != COUNT_CKPT) begin : g_counter
      logic [COUNT_WIDTH-1:0] count;
      logic                   count_clk;

      // the gate closes at the top, which makes the count saturate
      mlb_clock_gate u_count_gate (
        .clk_i   (clk),
        .enable_i((count_event[k] && !(&count)) || !rst_n),
        .clk_o   (count_clk)
      );

      always_ff @(posedge count_clk) begin
        count <= rst_n ? count + 1'b1 : '0;
      end

      assign counts[k] = count;
    end else begin : g_no_counter
      logic unused_event;

      assign unused_event = count_event[k];
      assign counts[k]    = '0;
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================
  logic [DATA_WIDTH-1:0] read_word [NUM_WORDS];
  logic [DATA_WIDTH-1:0] read_data;

  always_comb begin
    for (int i = 0; i < NUM_WORDS; i++) begin
      read_word[i] = '0;
    end

    read_word[WORD_ID]                                            = ID_VALUE;
    read_word[WORD_CONFIG]                                        = CONFIG_VALUE;
    read_word[WORD_CTRL][CTRL_LIMIT_LSB+:LIMIT_WIDTH]             = rollback_limit;
    read_word[WORD_CTRL][CTRL_IRQ_LSB+:NUM_EVENTS]                = irq_enable;
    read_word[WORD_INTERVAL][INTERVAL_WIDTH-1:0]                  = ckpt_interval;
    read_word[WORD_QUIESCE][TIMEOUT_WIDTH-1:0]                    = quiesce_timeout;
    read_word[WORD_RECOVERY][TIMEOUT_WIDTH-1:0]                   = recovery_timeout;
    read_word[WORD_STATUS][STATUS_STATE_LSB+:STATE_WIDTH]         = regs.state;
    read_word[WORD_STATUS][STATUS_VALID]                          = shift.bank_valid;
    read_word[WORD_STATUS][STATUS_CURRENT]                        = shift.bank_current;
    read_word[WORD_STATUS][STATUS_CAUSE_LSB+:CAUSE_WIDTH]         = regs.cause;
    read_word[WORD_STATUS][STATUS_BUSY]                           = cmp.selftest_busy;
    read_word[WORD_STATUS][STATUS_PENDING]                        = regs.pending;
    read_word[WORD_STATUS][STATUS_COMPARE_ON]                     = regs.compare_on;
    read_word[WORD_STATUS][STATUS_ROLLBACKS_LSB+:ROLLBACKS_WIDTH] = regs.rollbacks;
    read_word[WORD_EVENTS][NUM_EVENTS-1:0]                        = events;
    read_word[WORD_FIRST][COMPARE_GROUPS-1:0]                     = first_mismatch;
    read_word[WORD_RESULT][COMPARE_GROUPS-1:0]                    = cmp.selftest_result;
    read_word[WORD_CKPT_COUNT][COUNT_WIDTH-1:0]                   = counts[COUNT_CKPT];
    read_word[WORD_ROLLBACK_COUNT][COUNT_WIDTH-1:0]               = counts[COUNT_ROLLBACK];
    read_word[WORD_MISMATCH_COUNT][COUNT_WIDTH-1:0]               = counts[COUNT_MISMATCH];
  end

  // AND-OR of the decoded selects keeps the paddr to prdata path shallow
  always_comb begin
    read_data = '0;
    for (int i = 0; i < NUM_WORDS; i++) begin
      read_data |= read_word[i] & {DATA_WIDTH{hit[i]}};
    end
  end

  assign prdata = read_data;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  // pprot is ignored, and only the fields above are taken from pwdata.
  logic unused_inputs;

  assign unused_inputs = ^{pprot, pwdata};

endmodule
