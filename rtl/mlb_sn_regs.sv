// ============================================================================
// mlb_sn_regs.sv : node registers, commands and core handshakes
// ============================================================================

module mlb_sn_regs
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
  parameter int unsigned CHANNEL_WIDTH    = 8
) (
  input  logic                    clk,
  input  logic                    rst_n,
         mlb_sn_ctl_if.regs       ctl,
         mlb_sn_cfg_if.regs       cfg,
         mlb_mbist_if.regs        mbist,
         mlb_mbist_repair_if.regs repair,
  output logic                    quiesce_req,
  input  logic                    quiesce_ack,
  output logic                    core_reset_req,
  input  logic                    core_reset_ack,
  output logic                    scan_mode,
  input  logic                    repair_update,
  input  logic                    repair_wait,
  output logic                    mbist_active,
  output logic                    mbist_pass,
  output logic                    mbist_fail
);

  // ==========================================================================
  // Map
  // ==========================================================================
  localparam bit SCAN_EN = (NUM_CHANNELS > 0);
  localparam bit MBIST_EN = (NUM_MEMS > 0);

  localparam int unsigned NUM_WORDS = 32;
  localparam int unsigned WORD_INDEX_WIDTH = $clog2(NUM_WORDS);
  localparam int unsigned MARCH_WORDS = NUM_ELEMENTS * ELEMENT_WIDTH / REG_DATA_WIDTH;
  localparam int unsigned ELEMENTS_PER_WORD = REG_DATA_WIDTH / ELEMENT_WIDTH;
  localparam int unsigned SELECT_WIDTH = MBIST_EN ? NUM_MEMS : 1;
  localparam int unsigned COMMAND_WIDTH = CMD_APPLY + 1;

  localparam int unsigned WORD_ID = int'(REG_ID);
  localparam int unsigned WORD_CONFIG = int'(REG_CONFIG);
  localparam int unsigned WORD_STATUS = int'(REG_STATUS);
  localparam int unsigned WORD_COMMAND = int'(REG_COMMAND);
  localparam int unsigned WORD_SCAN_CTRL = int'(REG_SCAN_CTRL);
  localparam int unsigned WORD_SCAN_PACKETS = int'(REG_SCAN_PACKETS);
  localparam int unsigned WORD_SCAN_FAILS = int'(REG_SCAN_FAILS);
  localparam int unsigned WORD_SCAN_FIRST_FAIL = int'(REG_SCAN_FIRST_FAIL);
  localparam int unsigned WORD_SCAN_FAIL_CHANNELS = int'(REG_SCAN_FAIL_CHANNELS);
  localparam int unsigned WORD_MBIST_CTRL = int'(REG_MBIST_CTRL);
  localparam int unsigned WORD_MBIST_RESULT = int'(REG_MBIST_RESULT);
  localparam int unsigned WORD_MBIST_FIRST = int'(REG_MBIST_FIRST);
  localparam int unsigned WORD_MBIST_FIRST_BITS0 = int'(REG_MBIST_FIRST_BITS0);
  localparam int unsigned WORD_MBIST_FIRST_BITS1 = int'(REG_MBIST_FIRST_BITS1);
  localparam int unsigned WORD_MBIST_FAILS0 = int'(REG_MBIST_FAILS0);
  localparam int unsigned WORD_MARCH0 = int'(REG_MARCH0);
  localparam int unsigned WORD_REPAIR = int'(REG_REPAIR_BASE);

  function automatic logic [NUM_WORDS-1:0] word_range(int unsigned first, int unsigned count);
    return ((NUM_WORDS'(1) << count) - 1'b1) << first;
  endfunction

  localparam logic [NUM_WORDS-1:0] COMMON_WORDS = word_range(WORD_ID, WORD_SCAN_CTRL);
  localparam logic [NUM_WORDS-1:0] SCAN_WORDS = word_range(WORD_SCAN_CTRL, 5);
  localparam logic [NUM_WORDS-1:0] MBIST_WORDS = word_range(
      WORD_MBIST_CTRL, WORD_MARCH0 + MARCH_WORDS - WORD_MBIST_CTRL
  );
  localparam logic [NUM_WORDS-1:0] MARCH_WORD_SET = word_range(WORD_MARCH0, MARCH_WORDS);
  localparam logic [NUM_WORDS-1:0] RECORD_WORDS = word_range(WORD_MBIST_RESULT, 6);
  localparam logic [NUM_WORDS-1:0] REPAIR_WORDS = word_range(WORD_REPAIR, 2 * NUM_MEMS);

  localparam logic [NUM_WORDS-1:0] PRESENT_WORDS =
      COMMON_WORDS
    | (SCAN_EN ? SCAN_WORDS : '0)
    | (MBIST_EN ? MBIST_WORDS : '0)
    | REPAIR_WORDS;

  localparam logic [NUM_WORDS-1:0] READ_ONLY_WORDS = word_range(
      WORD_ID, 2
  ) | word_range(
      WORD_SCAN_PACKETS, 4
  ) | RECORD_WORDS;

  localparam logic [REG_DATA_WIDTH-1:0] CONFIG_VALUE = {
    4'd0,
    2'(SPARE_COLS),
    2'(SPARE_ROWS),
    MEM_READ_LATENCY == 2,
    7'(MEM_DATA_WIDTH),
    4'(MEM_ADDR_WIDTH),
    3'(NUM_MEMS),
    6'(NUM_CHANNELS),
    IN_ASYNC != 0,
    2'($clog2(BUS_WIDTH) - 3)
  };

  localparam logic [SETTLE_WIDTH-1:0] SETTLE_INITIAL = SETTLE_WIDTH'(SETTLE_RESET);
  localparam logic [PACKET_WORDS_WIDTH-1:0] WORDS_INITIAL = PACKET_WORDS_WIDTH'(PACKET_WORDS_RESET);
  localparam int unsigned UNLOAD_LENGTH = NUM_CHANNELS;
  localparam int unsigned COMPARE_LENGTH = 3 * NUM_CHANNELS;

  localparam int unsigned BUS_SHIFT = $clog2(BUS_WIDTH);
  localparam int unsigned OFFSET_WORDS_WIDTH = SLICE_OFFSET_WIDTH - BUS_SHIFT;
  localparam int unsigned SUM_WIDTH = OFFSET_WORDS_WIDTH + 1;
  localparam int unsigned EXCESS_WIDTH = 4;
  localparam int unsigned EXCESS_ENTRIES = 2 * BUS_WIDTH;

  // Bus words that a slice starting at bit r of a word covers, less one,
  // for r and the mode
  function automatic logic [EXCESS_ENTRIES*EXCESS_WIDTH-1:0] excess_table();
    logic [EXCESS_ENTRIES*EXCESS_WIDTH-1:0] table_bits;
    for (int mode = 0; mode < 2; mode++) begin
      for (int r = 0; r < BUS_WIDTH; r++) begin
        int unsigned length = (mode != 0) ? COMPARE_LENGTH : UNLOAD_LENGTH;
        table_bits[(mode*BUS_WIDTH+r)*EXCESS_WIDTH+:EXCESS_WIDTH] =
            EXCESS_WIDTH'((r + length + BUS_WIDTH - 1) / BUS_WIDTH - 1);
      end
    end
    return table_bits;
  endfunction

  localparam logic [EXCESS_ENTRIES*EXCESS_WIDTH-1:0] EXCESS = excess_table();

  // The top bits of the handshake state are hold and the inverse of
  // core_reset_req. quiesce_req tells the quiesce wait from idle and the
  // leave from the quiesce-low wait, which share their codes.
  localparam int unsigned HOLD_BIT = 3;
  localparam int unsigned RUN_BIT = 2;

  typedef enum logic [3:0] {
    HS_IDLE        = 4'b0100,
    HS_QUIESCE_LOW = 4'b0101,
    HS_RESET_LOW   = 4'b0110,
    HS_OPEN        = 4'b0000,
    HS_FIRST_EDGE  = 4'b0001,
    HS_SECOND_EDGE = 4'b0010,
    HS_ENTRY       = 4'b1100,
    HS_HELD        = 4'b1101,
    HS_RELEASE     = 4'b1110,
    HS_EXIT        = 4'b1000,
    HS_REPAIR_WAIT = 4'b1001,
    HS_RELEASE_REQ = 4'b1010
  } hs_state_e;

  hs_state_e                 state;
  hs_state_e                 state_next;
  logic                      quiesce_next;

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic      [NUM_WORDS-1:0] hit;
  logic                      mapped;
  logic                      busy;

  assign hit    = (ctl.addr[REG_ADDR_WIDTH-1:WORD_INDEX_WIDTH] == '0)
                ? (NUM_WORDS'(1) << ctl.addr[WORD_INDEX_WIDTH-1:0]) & PRESENT_WORDS : '0;
  assign mapped = |hit;
  assign busy = (state != HS_IDLE) || quiesce_req;

  // ==========================================================================
  // Refusal rules
  // ==========================================================================
  logic [ COMMAND_WIDTH-1:0] command;
  logic                      command_refused;
  logic                      start_refused;
  logic                      abort_refused;
  logic                      apply_refused;
  logic                      scan_refused;
  logic                      march_refused;
  logic [OP_COUNT_WIDTH-1:0] operations;
  logic                      repair_refused;
  logic                      write_refused;
  logic                      refused;
  logic                      write_enable;
  logic                      scan_enable;
  logic [  SELECT_WIDTH-1:0] select;
  logic [REG_DATA_WIDTH-1:0] march           [MARCH_WORDS];
  logic [REG_DATA_WIDTH-1:0] load_data;

  assign command = ctl.wdata[COMMAND_WIDTH-1:0];

  // The repair registers ignore their write data in reset, so it is held at
  // zero there and shares its gates with the program's zero reset bits.
  assign load_data = rst_n ? ctl.wdata : '0;

  assign start_refused = !MBIST_EN || busy || (select == '0)
                       || (march[0][ELEMENT_COUNT_LSB+:OP_COUNT_WIDTH] == '0);
  assign abort_refused = !mbist_active && !scan_enable;
  assign apply_refused = !MBIST_EN || busy;

  always_comb begin
    unique case (command)
      COMMAND_WIDTH'(1 << CMD_BIST_START): command_refused = start_refused;
      COMMAND_WIDTH'(1 << CMD_ABORT):      command_refused = abort_refused;
      COMMAND_WIDTH'(1 << CMD_APPLY):      command_refused = apply_refused;
      default:                             command_refused = 1'b1;
    endcase
  end

  always_comb begin
    march_refused = mbist_active;
    operations    = '0;
    for (int e = 0; e < ELEMENTS_PER_WORD; e++) begin
      operations = ctl.wdata[e*ELEMENT_WIDTH+ELEMENT_COUNT_LSB+:OP_COUNT_WIDTH];
      if (operations > OP_COUNT_WIDTH'(MAX_OPS)) begin
        march_refused = 1'b1;
      end
    end
  end

  assign repair_refused = mbist_active || repair.shifting || !repair.wdata_valid;

  assign write_refused = |(hit & READ_ONLY_WORDS)
                       | (hit[WORD_COMMAND] & command_refused)
                       | (hit[WORD_SCAN_CTRL] & scan_refused)
                       | (hit[WORD_MBIST_CTRL] & mbist_active)
                       | (|(hit & MARCH_WORD_SET) & march_refused)
                       | (|(hit & REPAIR_WORDS) & repair_refused);

  // A READ is refused only for an unmapped address.
  assign refused = !mapped || (!ctl.rd_req && write_refused);
  assign write_enable = ctl.wr_req && !refused;

  assign ctl.refused = refused;

  // ==========================================================================
  // Commits
  // ==========================================================================
  logic command_write;
  logic start_commit;
  logic abort_commit;
  logic apply_commit;
  logic scan_write;
  logic enable_commit;
  logic stop_commit;
  logic status_write;

  assign command_write = write_enable && hit[WORD_COMMAND];
  assign start_commit  = command_write && command[CMD_BIST_START];
  assign abort_commit  = command_write && command[CMD_ABORT];
  assign apply_commit  = command_write && command[CMD_APPLY];

  assign scan_write    = write_enable && hit[WORD_SCAN_CTRL];
  assign enable_commit = scan_write && ctl.wdata[SC_ENABLE] && !scan_enable;
  assign stop_commit   = abort_commit || (scan_write && scan_enable);

  assign status_write  = write_enable && hit[WORD_STATUS];

  // ==========================================================================
  // Scan configuration
  // ==========================================================================
  logic                          scan_mode_bit;
  logic [      SETTLE_WIDTH-1:0] settle;
  logic [PACKET_WORDS_WIDTH-1:0] packet_words;
  logic [SLICE_OFFSET_WIDTH-1:0] slice_offset;

  if (SCAN_EN) begin : g_scan_ctrl
    logic                          write_mode;
    logic [      SETTLE_WIDTH-1:0] write_settle;
    logic [PACKET_WORDS_WIDTH-1:0] write_words;
    logic [SLICE_OFFSET_WIDTH-1:0] write_offset;
    logic [      EXCESS_WIDTH-1:0] excess;
    logic [         SUM_WIDTH-1:0] offset_words;
    logic [         SUM_WIDTH-1:0] payload_words;
    logic [         SUM_WIDTH-1:0] end_words;
    logic                          past_payload;
    logic                          config_bad;
    logic                          enable_refused;
    logic                          fields_clk;

    assign write_mode = ctl.wdata[SC_MODE];
    assign write_settle = ctl.wdata[SC_SETTLE_LSB+:SETTLE_WIDTH];
    assign write_words = ctl.wdata[SC_WORDS_LSB+:PACKET_WORDS_WIDTH];
    assign write_offset = ctl.wdata[SC_OFFSET_LSB+:SLICE_OFFSET_WIDTH];

    // The slice ends past the payload when the offset's whole words plus
    // the excess reach PACKET_WORDS. The sum and the compare are ripple
    // chains, which map smaller than the operators' prefix adders.
    assign excess = EXCESS[{write_mode, write_offset[BUS_SHIFT-1:0]}*EXCESS_WIDTH+:EXCESS_WIDTH];
    assign offset_words = SUM_WIDTH'(write_offset[SLICE_OFFSET_WIDTH-1:BUS_SHIFT]);
    assign payload_words = SUM_WIDTH'(write_words);

    always_comb begin
      logic carry;
      logic no_borrow;

      carry = 1'b0;
      for (int i = 0; i < SUM_WIDTH; i++) begin
        logic addend;

        addend       = (i < EXCESS_WIDTH) ? excess[i%EXCESS_WIDTH] : 1'b0;
        end_words[i] = offset_words[i] ^ addend ^ carry;
        carry        = (offset_words[i] & addend) | (carry & (offset_words[i] ^ addend));
      end

      no_borrow = 1'b1;
      for (int i = 0; i < SUM_WIDTH; i++) begin
        no_borrow = (end_words[i] & !payload_words[i])
                  | ((end_words[i] | !payload_words[i]) & no_borrow);
      end
      past_payload = no_borrow;
    end

    assign config_bad   = (write_settle < SETTLE_WIDTH'(SETTLE_MIN))
                        || (write_settle > SETTLE_WIDTH'(SETTLE_MAX))
                        || (write_words == '0)
                        || past_payload;

    // While enabled only a disabling write is taken, and it keeps the fields.
    // A BIST run keeps the node busy, so busy alone refuses an enable.
    assign enable_refused = ctl.wdata[SC_ENABLE] && busy;
    assign scan_refused = scan_enable ? ctl.wdata[SC_ENABLE] : (config_bad || enable_refused);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        scan_enable <= 1'b0;
      end else if (scan_write || abort_commit) begin
        scan_enable <= scan_write && ctl.wdata[SC_ENABLE];
      end
    end

    // The fields change only on a taken write, so a gated clock replaces the
    // hold mux. The gate stays open in reset for the synchronous load.
    mlb_clock_gate u_fields_gate (
      .clk_i   (clk),
      .enable_i((scan_write && !scan_enable) || !rst_n),
      .clk_o   (fields_clk)
    );

    always_ff @(posedge fields_clk) begin
      if (!rst_n) begin
        scan_mode_bit <= MODE_UNLOAD;
        settle        <= SETTLE_INITIAL;
        packet_words  <= WORDS_INITIAL;
        slice_offset  <= '0;
      end else begin
        scan_mode_bit <= write_mode;
        settle        <= write_settle;
        packet_words  <= write_words;
        slice_offset  <= write_offset;
      end
    end
  end else begin : g_no_scan_ctrl
    assign scan_refused  = 1'b1;
    assign scan_enable   = 1'b0;
    assign scan_mode_bit = MODE_UNLOAD;
    assign settle        = SETTLE_INITIAL;
    assign packet_words  = WORDS_INITIAL;
    assign slice_offset  = '0;
  end

  assign cfg.scan_enabled = scan_enable;
  assign cfg.mode         = scan_mode_bit;
  assign cfg.settle       = settle;
  assign cfg.slice_offset = slice_offset;
  assign cfg.clear        = enable_commit;
  assign ctl.packet_words = packet_words;

  // ==========================================================================
  // BIST configuration and program
  // ==========================================================================
  logic [1:0] background;
  logic       repair_enable;

  if (MBIST_EN) begin : g_mbist_ctrl
    localparam logic [SELECT_WIDTH-1:0] SELECT_INITIAL = '1;

    logic                   ctrl_clk;
    logic [MARCH_WORDS-1:0] march_clk;

    mlb_clock_gate u_ctrl_gate (
      .clk_i   (clk),
      .enable_i((write_enable && hit[WORD_MBIST_CTRL]) || !rst_n),
      .clk_o   (ctrl_clk)
    );

    always_ff @(posedge ctrl_clk) begin
      if (!rst_n) begin
        select        <= SELECT_INITIAL;
        background    <= BG_SOLID;
        repair_enable <= 1'b0;
      end else begin
        select        <= ctl.wdata[MC_SELECT_LSB+:SELECT_WIDTH];
        background    <= ctl.wdata[MC_BACKGROUND_LSB+:2];
        repair_enable <= ctl.wdata[MC_REPAIR_EN];
      end
    end

    for (genvar k = 0; k < MARCH_WORDS; k++) begin : g_march
      mlb_clock_gate u_march_gate (
        .clk_i   (clk),
        .enable_i((write_enable && hit[WORD_MARCH0+k]) || !rst_n),
        .clk_o   (march_clk[k])
      );

      logic [REG_DATA_WIDTH-1:0] elements;

      always_ff @(posedge march_clk[k]) begin
        elements <= rst_n ? ctl.wdata : MARCH_RESET[k*REG_DATA_WIDTH+:REG_DATA_WIDTH];
      end

      assign march[k] = elements;
    end
  end else begin : g_no_mbist_ctrl
    assign select        = '0;
    assign background    = BG_SOLID;
    assign repair_enable = 1'b0;
    for (genvar k = 0; k < MARCH_WORDS; k++) begin : g_march
      assign march[k] = MARCH_RESET[k*REG_DATA_WIDTH+:REG_DATA_WIDTH];
    end
  end

  assign mbist.select     = select;
  assign mbist.background = background;
  assign mbist.repair_en  = repair_enable;

  always_comb begin
    for (int k = 0; k < MARCH_WORDS; k++) begin
      mbist.march[k*REG_DATA_WIDTH+:REG_DATA_WIDTH] = march[k];
    end
  end

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  logic quiesce_ack_sync;
  logic reset_ack_sync;

  mlb_sync u_sync_quiesce_ack (
    .clk    (clk),
    .rst_n  (rst_n),
    .async_i(quiesce_ack),
    .sync_o (quiesce_ack_sync)
  );

  // Not cleared by rst_n, because the release must see an acknowledge that
  // is still high from a request that fell before the reset.
  mlb_sync u_sync_core_reset_ack (
    .clk    (clk),
    .rst_n  (1'b1),
    .async_i(core_reset_ack),
    .sync_o (reset_ack_sync)
  );

  // ==========================================================================
  // Handshake sequencer
  // ==========================================================================
  logic hold;
  logic scan_active;
  logic scan_done;
  logic update_taken;
  logic run_end;
  logic bist_end;

  assign hold           = state[HOLD_BIT];
  assign core_reset_req = !state[RUN_BIT];

  assign scan_done      = !scan_enable && !cfg.busy;
  assign run_end        = (state_next == HS_IDLE) && !quiesce_next;
  assign bist_end       = mbist_active && run_end;

  // repair_update copies only while the core is in reset with its clock stopped
  assign update_taken   = repair_update && core_reset_req && hold;

  always_comb begin
    state_next   = state;
    quiesce_next = quiesce_req;

    unique case (state)
      // With quiesce_req high this is the quiesce wait. A stop before the
      // acknowledge keeps quiesce_req up until it is seen, so that no
      // acknowledge is still in the synchronizer at the next entry.
      HS_IDLE: begin
        if (!quiesce_req) begin
          quiesce_next = start_commit || apply_commit || enable_commit;
        end else if (quiesce_ack_sync) begin
          state_next   = stop_commit ? HS_QUIESCE_LOW : HS_ENTRY;
          quiesce_next = !stop_commit;
        end else if (stop_commit) begin
          state_next = HS_QUIESCE_LOW;
        end
      end

      // with quiesce_req high this is the leave, waiting for the acknowledge
      HS_QUIESCE_LOW: begin
        if (quiesce_ack_sync) begin
          quiesce_next = 1'b0;
        end else if (!quiesce_req) begin
          state_next = HS_IDLE;
        end
      end

      HS_ENTRY: begin
        state_next = HS_HELD;
      end

      // scan waits for a running pulse sequence, BIST for the drained engine
      HS_HELD: begin
        if (mbist_active ? mbist.done : (!scan_active || scan_done)) begin
          state_next = HS_EXIT;
        end
      end

      HS_EXIT: begin
        if (reset_ack_sync) begin
          state_next = HS_OPEN;
        end
      end

      // the core gets two clock edges with core_reset_req still high
      HS_OPEN: begin
        state_next = HS_FIRST_EDGE;
      end

      HS_FIRST_EDGE: begin
        state_next = HS_SECOND_EDGE;
      end

      HS_SECOND_EDGE: begin
        state_next = HS_RESET_LOW;
      end

      HS_RESET_LOW: begin
        if (!reset_ack_sync) begin
          state_next   = HS_QUIESCE_LOW;
          quiesce_next = 1'b0;
        end
      end

      // core_reset_req rises in the release once the acknowledge is low
      HS_RELEASE: begin
        if (!reset_ack_sync) begin
          state_next = HS_RELEASE_REQ;
        end
      end

      // An update that comes before the acknowledge counts, and the release
      // then waits for the acknowledge alone, as an exit does.
      HS_RELEASE_REQ: begin
        if (reset_ack_sync) begin
          state_next = (repair_wait && !update_taken) ? HS_REPAIR_WAIT : HS_OPEN;
        end else if (repair_wait && update_taken) begin
          state_next = HS_EXIT;
        end
      end

      HS_REPAIR_WAIT: begin
        if (update_taken) begin
          state_next = HS_OPEN;
        end
      end

      default: begin
        state_next = HS_RELEASE;
      end
    endcase
  end

  // hold comes out of reset high, so a reset in mid-scan or mid-run keeps
  // the core stopped until the release. core_reset_req rises in reset and in
  // the release only while the acknowledge is low, so that a request that
  // fell just before the reset is not raised again under its old acknowledge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= (core_reset_req || !reset_ack_sync) ? HS_RELEASE_REQ : HS_RELEASE;
      quiesce_req  <= 1'b0;
      scan_active  <= 1'b0;
      mbist_active <= 1'b0;
    end else begin
      state       <= state_next;
      quiesce_req <= quiesce_next;

      // scan_active rises when the gate has closed, one edge after hold
      if (state == HS_ENTRY) begin
        scan_active <= scan_enable;
      end else if (scan_done) begin
        scan_active <= 1'b0;
      end

      if (start_commit) begin
        mbist_active <= 1'b1;
      end else if (run_end) begin
        mbist_active <= 1'b0;
      end
    end
  end

  assign cfg.hold        = hold;
  assign cfg.scan_active = scan_active;
  assign scan_mode       = scan_active;

  // ==========================================================================
  // Engine and repair strobes
  // ==========================================================================
  // An ABORT in the cycle of the start goes out with it, so the engine
  // clears its records and ends at once. An APPLY run is the one run that
  // neither starts the engine nor enables the scan host.
  logic entry;
  logic bist_running;

  assign entry              = (state == HS_ENTRY);
  assign bist_running       = (state == HS_HELD) && mbist_active && !mbist.done;

  assign mbist.start        = entry && mbist_active;
  assign mbist.abort        = abort_commit && (mbist.start || bist_running);

  assign repair.index       = ctl.addr[MEM_INDEX_WIDTH:0];
  assign repair.write       = write_enable && |(hit & REPAIR_WORDS);
  assign repair.wdata       = load_data;
  assign repair.apply       = (entry && !mbist_active && !scan_enable) || update_taken;
  assign repair.bist_active = mbist_active;

  // ==========================================================================
  // Verdict
  // ==========================================================================
  // A selected memory left at NOT_RUN means the run was stopped, which sets
  // neither pass nor fail. A run abandoned in the entry never started the
  // engine, whose results are still the previous run's.
  logic [SELECT_WIDTH-1:0] memory_good;
  logic [SELECT_WIDTH-1:0] memory_stopped;
  logic                    verdict_pass;
  logic                    verdict_stopped;
  logic                    records_stale;

  for (genvar m = 0; m < SELECT_WIDTH; m++) begin : g_verdict
    mem_result_e result;

    assign result = mem_result_e'(mbist.result[m*RESULT_WIDTH+:RESULT_WIDTH]);
    assign memory_good[m] = !mbist.select[m] || result == RESULT_GOOD || result == RESULT_REPAIRED;
    assign memory_stopped[m] = mbist.select[m] && result == RESULT_NOT_RUN;
  end

  assign verdict_pass    = &memory_good;
  assign verdict_stopped = |memory_stopped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mbist_pass <= 1'b0;
      mbist_fail <= 1'b0;
    end else if (start_commit) begin
      mbist_pass <= 1'b0;
      mbist_fail <= 1'b0;
    end else if (bist_end) begin
      mbist_pass <= verdict_pass && !records_stale;
      mbist_fail <= !verdict_pass && !verdict_stopped && !records_stale;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  logic scan_ready;
  logic tails_loaded;
  logic overrun_stop;
  logic bist_done;
  logic scan_fail;
  logic overrun;
  logic overflow;
  logic repair_stray;

  // An event in the same cycle as the clearing write wins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_done    <= 1'b0;
      scan_fail    <= 1'b0;
      overrun      <= 1'b0;
      overflow     <= 1'b0;
      repair_stray <= 1'b0;
    end else begin
      bist_done <= bist_end
                || (bist_done && !start_commit && !(status_write && ctl.wdata[ST_BIST_DONE]));
      scan_fail <= cfg.fail_event || cfg.overrun_event
                || (scan_fail && !enable_commit && !(status_write && ctl.wdata[ST_SCAN_FAIL]));
      overrun <= cfg.overrun_event
              || (overrun && !enable_commit && !(status_write && ctl.wdata[ST_OVERRUN]));
      overflow <= ctl.overflow || (overflow && !(status_write && ctl.wdata[ST_OVERFLOW]));
      repair_stray <= (repair_update && !update_taken)
                   || (repair_stray && !(status_write && ctl.wdata[ST_REPAIR_STRAY]));
    end
  end

  // SCAN_READY rises two edges after scan_active, once the scan-out register
  // holds the tails. It falls with the disabling commit and stays low after
  // an overrun until the host is enabled again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tails_loaded <= 1'b0;
      overrun_stop <= 1'b0;
      scan_ready   <= 1'b0;
    end else begin
      tails_loaded <= scan_active;
      overrun_stop <= cfg.overrun_event || (overrun_stop && !enable_commit);
      scan_ready   <= scan_active && tails_loaded && scan_enable && !stop_commit
                   && !cfg.overrun_event && !overrun_stop;
    end
  end

  // The engine clears its records with the start pulse, so they read as
  // cleared from the BIST_START commit on. A run abandoned in the entry
  // never sends the pulse, and the records stay hidden until the next start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_stale <= 1'b0;
    end else if (start_commit) begin
      records_stale <= 1'b1;
    end else if (mbist.start) begin
      records_stale <= 1'b0;
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================
  logic [REG_DATA_WIDTH-1:0] read_word   [NUM_WORDS];
  logic [     NUM_WORDS-1:0] read_select;
  logic [REG_DATA_WIDTH-1:0] read_data;

  always_comb begin
    for (int i = 0; i < NUM_WORDS; i++) begin
      read_word[i] = '0;
    end

    read_word[WORD_ID]                                           = ID_VALUE;
    read_word[WORD_CONFIG]                                       = CONFIG_VALUE;
    read_word[WORD_STATUS][ST_SCAN_READY]                        = scan_ready;
    read_word[WORD_STATUS][ST_BIST_ACTIVE]                       = mbist_active;
    read_word[WORD_STATUS][ST_BUSY]                              = busy;
    read_word[WORD_STATUS][ST_BIST_PASS]                         = mbist_pass;
    read_word[WORD_STATUS][ST_BIST_FAIL]                         = mbist_fail;
    read_word[WORD_STATUS][ST_BIST_DONE]                         = bist_done;
    read_word[WORD_STATUS][ST_SCAN_FAIL]                         = scan_fail;
    read_word[WORD_STATUS][ST_OVERRUN]                           = overrun;
    read_word[WORD_STATUS][ST_OVERFLOW]                          = overflow;
    read_word[WORD_STATUS][ST_REPAIR_STRAY]                      = repair_stray;

    read_word[WORD_SCAN_CTRL][SC_ENABLE]                         = scan_enable;
    read_word[WORD_SCAN_CTRL][SC_MODE]                           = scan_mode_bit;
    read_word[WORD_SCAN_CTRL][SC_SETTLE_LSB+:SETTLE_WIDTH]       = settle;
    read_word[WORD_SCAN_CTRL][SC_WORDS_LSB+:PACKET_WORDS_WIDTH]  = packet_words;
    read_word[WORD_SCAN_CTRL][SC_OFFSET_LSB+:SLICE_OFFSET_WIDTH] = slice_offset;
    read_word[WORD_SCAN_PACKETS][SCAN_PACKET_WIDTH-1:0]          = cfg.packets;
    read_word[WORD_SCAN_FAILS][SCAN_FAIL_COUNT_WIDTH-1:0]        = cfg.fail_count;
    read_word[WORD_SCAN_FIRST_FAIL][SCAN_PACKET_WIDTH-1:0]       = cfg.first_fail;
    read_word[WORD_SCAN_FAIL_CHANNELS][CHANNEL_WIDTH-1:0]        = cfg.fail_channels;

    read_word[WORD_MBIST_CTRL][MC_SELECT_LSB+:SELECT_WIDTH]      = select;
    read_word[WORD_MBIST_CTRL][MC_BACKGROUND_LSB+:2]             = background;
    read_word[WORD_MBIST_CTRL][MC_REPAIR_EN]                     = repair_enable;
    for (int m = 0; m < SELECT_WIDTH; m++) begin
      read_word[WORD_MBIST_RESULT][m*RESULT_WIDTH+:RESULT_WIDTH] =
          mbist.result[m*RESULT_WIDTH+:RESULT_WIDTH];
      read_word[WORD_MBIST_FAILS0+(m>>1)][(m&1)*MEM_FAIL_COUNT_WIDTH+:MEM_FAIL_COUNT_WIDTH] =
          mbist.fail_count[m*MEM_FAIL_COUNT_WIDTH+:MEM_FAIL_COUNT_WIDTH];
    end
    read_word[WORD_MBIST_FIRST][MF_VALID] = mbist.first_valid;
    read_word[WORD_MBIST_FIRST][MF_MEM_LSB+:MEM_INDEX_WIDTH] = mbist.first_mem;
    read_word[WORD_MBIST_FIRST][MF_ADDR_LSB+:MEM_ADDR_WIDTH] = mbist.first_addr;
    {read_word[WORD_MBIST_FIRST_BITS1], read_word[WORD_MBIST_FIRST_BITS0]} =
        (2 * REG_DATA_WIDTH)'(mbist.first_bits);
    for (int k = 0; k < MARCH_WORDS; k++) begin
      read_word[WORD_MARCH0+k] = march[k];
    end
    for (int r = 0; r < 2 * MAX_MEMS; r++) begin
      read_word[WORD_REPAIR+r] = repair.rdata;
    end
  end

  // AND-OR of decoded selects, records masked between BIST_START and the
  // engine start
  assign read_select = hit & ~(records_stale ? RECORD_WORDS : '0);

  always_comb begin
    read_data = '0;
    for (int i = 0; i < NUM_WORDS; i++) begin
      read_data |= read_word[i] & {REG_DATA_WIDTH{read_select[i]}};
    end
  end

  assign ctl.rdata = read_data;

endmodule
