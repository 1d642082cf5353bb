// ============================================================================
// mlb_mbist_repair.sv : staging and active repair registers, repair chain
// ============================================================================

module mlb_mbist_repair
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS   = 2,
  parameter int unsigned ADDR_WIDTH = 10,
  parameter int unsigned DATA_WIDTH = 32,
  parameter int unsigned SPARE_ROWS = 2,
  parameter int unsigned SPARE_COLS = 2,

  localparam int unsigned ROW_SLOTS = (SPARE_ROWS > 0) ? SPARE_ROWS : 1,
  localparam int unsigned COL_SLOTS = (SPARE_COLS > 0) ? SPARE_COLS : 1,
  localparam int unsigned ROW_PORTS = NUM_MEMS * ROW_SLOTS,
  localparam int unsigned COL_PORTS = NUM_MEMS * COL_SLOTS
) (
  input  logic                                                      clk,
  input  logic                                                      rst_n,
         mlb_mbist_ra_if.repair                                     ra,
         mlb_mbist_repair_if.repair                                 regs,
  input  logic                                                      repair_shift,
  input  logic                                                      repair_si,
  output logic                                                      repair_so,
  output logic                      [                ROW_PORTS-1:0] row_en,
  output logic                      [     ROW_PORTS*ADDR_WIDTH-1:0] row_addr,
  output logic                      [                COL_PORTS-1:0] col_en,
  output logic                      [COL_PORTS*BIT_INDEX_WIDTH-1:0] col_idx
);

  // ==========================================================================
  // Layout of one memory
  // ==========================================================================
  // Bit 0 is nearest repair_so. Each spare is its address or bit index, least
  // significant bit first, then its enable. Rows come before columns.
  localparam int unsigned INDEX_WIDTH = $clog2(DATA_WIDTH);
  localparam int unsigned ROW_BITS = ADDR_WIDTH + 1;
  localparam int unsigned COL_BITS = INDEX_WIDTH + 1;
  localparam int unsigned ROW_FIELDS = SPARE_ROWS * ROW_BITS;
  localparam int unsigned COL_FIELDS = SPARE_COLS * COL_BITS;
  localparam int unsigned MEM_BITS = ROW_FIELDS + COL_FIELDS;
  localparam int unsigned CHAIN_BITS = NUM_MEMS * MEM_BITS;
  localparam int unsigned CHAIN_SLOTS = (CHAIN_BITS > 0) ? CHAIN_BITS : 1;
  localparam int unsigned MEM_SLOTS = (MEM_BITS > 0) ? MEM_BITS : 1;
  localparam int unsigned INDEX_LIMIT_WIDTH = BIT_INDEX_WIDTH + 1;
  localparam int unsigned ROWS_PER_REG = REG_DATA_WIDTH / ROW_ENTRY_WIDTH;
  localparam int unsigned COLS_PER_REG = REG_DATA_WIDTH / COL_ENTRY_WIDTH;

  if (NUM_MEMS == 0 || NUM_MEMS > MAX_MEMS || SPARE_ROWS > MAX_SPARES || SPARE_COLS > MAX_SPARES
      || ADDR_WIDTH > MAX_ADDR_WIDTH || DATA_WIDTH > MAX_DATA_WIDTH) begin : g_range_error
    $error("mlb_mbist_repair: parameter outside the datasheet range");
  end

  // the chain, memory m at bits m * MEM_BITS, bit 0 at repair_so
  logic [CHAIN_SLOTS-1:0] staging;
  logic [CHAIN_SLOTS-1:0] active;
  logic [  MEM_SLOTS-1:0] alloc_image;

  assign regs.shifting = repair_shift;

  // ==========================================================================
  // Column index check
  // ==========================================================================
  // a column write is refused when an enabled column names a bit at or past DW
  always_comb begin
    logic index_over;
    index_over = 1'b0;
    for (int slot = 0; slot < int'(SPARE_COLS); slot++) begin
      index_over |= regs.wdata[slot*COL_ENTRY_WIDTH+COL_ENABLE]
                    && ({1'b0, regs.wdata[slot*COL_ENTRY_WIDTH+:BIT_INDEX_WIDTH]}
                        >= INDEX_LIMIT_WIDTH'(DATA_WIDTH));
    end
    regs.wdata_valid = !(regs.index[0] && index_over);
  end

  if (MEM_BITS == 0) begin : g_no_spares
    logic unused_inputs;

    assign unused_inputs = ^{clk, rst_n, repair_si, regs.write, regs.apply, regs.bist_active,
                             regs.index, regs.wdata, ra.mem, ra.clear, ra.load, ra.commit,
                             ra.restore, ra.row_enable, ra.row_addr[0], ra.col_enable,
                             ra.col_index[0], staging, active, alloc_image};

    assign staging = '0;
    assign active = '0;
    assign alloc_image = '0;
    assign regs.rdata = '0;
    assign repair_so = 1'b0;
    assign row_en = '0;
    assign row_addr = '0;
    assign col_en = '0;
    assign col_idx = '0;

  end else begin : g_spares
    logic [               MEM_BITS-1:0] write_image;
    logic                               take_active;
    logic                               take_write;
    logic                               take_shift;
    logic                               take_fill;
    logic                               take_copy;
    logic [             2*NUM_MEMS-1:0] register_hit;
    logic [               NUM_MEMS-1:0] rows_enable;
    logic [               NUM_MEMS-1:0] cols_enable;
    logic [               NUM_MEMS-1:0] active_enable;
    logic [             CHAIN_BITS-1:0] shifted;
    logic [NUM_MEMS*REG_DATA_WIDTH-1:0] read_parts;

    assign shifted = {repair_si, staging[CHAIN_BITS-1:1]};

    // ========================================================================
    // Load control
    // ========================================================================
    // The selects come from a module of their own, so synthesis takes each as
    // one net and maps every stage and read bit to a single AND-OR gate. With
    // the decode in this module it folds the index bits into every read bit as
    // multiplexers, at about twice the gates.
    mlb_mbist_repair_ctrl #(
      .NUM_MEMS(NUM_MEMS)
    ) u_ctrl (
      .rst_n        (rst_n),
      .repair_shift (repair_shift),
      .bist_active  (regs.bist_active),
      .index        (regs.index),
      .write        (regs.write),
      .apply        (regs.apply),
      .mem          (ra.mem),
      .clear        (ra.clear),
      .load         (ra.load),
      .commit       (ra.commit),
      .restore      (ra.restore),
      .take_active  (take_active),
      .take_write   (take_write),
      .take_shift   (take_shift),
      .take_fill    (take_fill),
      .take_copy    (take_copy),
      .register_hit (register_hit),
      .rows_enable  (rows_enable),
      .cols_enable  (cols_enable),
      .active_enable(active_enable)
    );

    // ========================================================================
    // Images of one memory from the analysis and from a register write
    // ========================================================================
    for (genvar slot = 0; slot < SPARE_ROWS; slot++) begin : g_row_image
      localparam int unsigned BASE = slot * ROW_BITS;
      localparam int unsigned FIELD = slot * ROW_ENTRY_WIDTH;

      assign alloc_image[BASE+:ROW_BITS] = {ra.row_enable[slot], ra.row_addr[slot]};
      assign write_image[BASE+:ROW_BITS] = {
        regs.wdata[FIELD+ROW_ENABLE], regs.wdata[FIELD+:ADDR_WIDTH]
      };
    end

    for (genvar slot = 0; slot < SPARE_COLS; slot++) begin : g_col_image
      localparam int unsigned BASE = ROW_FIELDS + slot * COL_BITS;
      localparam int unsigned FIELD = slot * COL_ENTRY_WIDTH;

      assign alloc_image[BASE+:COL_BITS] = {
        ra.col_enable[slot], ra.col_index[slot][INDEX_WIDTH-1:0]
      };
      assign write_image[BASE+:COL_BITS] = {
        regs.wdata[FIELD+COL_ENABLE], regs.wdata[FIELD+:INDEX_WIDTH]
      };

      // the analysis never sets index bits at or above the data width
      if (INDEX_WIDTH < BIT_INDEX_WIDTH) begin : g_index_top
        logic unused_index_top;
        assign unused_index_top = ^ra.col_index[slot][BIT_INDEX_WIDTH-1:INDEX_WIDTH];
      end
    end

    if (SPARE_ROWS == 0) begin : g_no_row_inputs
      logic unused_rows;
      assign unused_rows = ^{ra.row_enable, ra.row_addr[0], rows_enable};
    end

    if (SPARE_COLS == 0) begin : g_no_col_inputs
      logic unused_cols;
      assign unused_cols = ^{ra.col_enable, ra.col_index[0], cols_enable};
    end

    // ========================================================================
    // Memories
    // ========================================================================
    for (genvar mem = 0; mem < NUM_MEMS; mem++) begin : g_mem
      logic                                         active_clk;
      logic [    MEM_BITS-1:0]                      active_next;
      logic [    MEM_BITS-1:0]                      active_q;
      logic [    MEM_BITS-1:0]                      stage;
      logic [ROWS_PER_REG-1:0][ROW_ENTRY_WIDTH-1:0] rows_read;
      logic [COLS_PER_REG-1:0][COL_ENTRY_WIDTH-1:0] cols_read;

      // ======================================================================
      // Stages
      // ======================================================================
      // Each group of flops loads through its own clock gate, so no bit needs
      // a hold multiplexer.
      if (SPARE_ROWS > 0) begin : g_row_stage
        logic                  stage_clk;
        logic [ROW_FIELDS-1:0] rows_next;
        logic [ROW_FIELDS-1:0] rows_q;

        assign rows_next   = ({ROW_FIELDS{take_active}} & active_q[ROW_FIELDS-1:0])
            | ({ROW_FIELDS{take_write}} & write_image[ROW_FIELDS-1:0])
            | ({ROW_FIELDS{take_shift}} & shifted[mem*MEM_BITS+:ROW_FIELDS]);

        mlb_clock_gate u_gate (
          .clk_i   (clk),
          .enable_i(rows_enable[mem]),
          .clk_o   (stage_clk)
        );

        always_ff @(posedge stage_clk) begin
          rows_q <= rows_next;
        end

        assign staging[mem*MEM_BITS+:ROW_FIELDS] = rows_q;
      end

      if (SPARE_COLS > 0) begin : g_col_stage
        logic                  stage_clk;
        logic [COL_FIELDS-1:0] cols_next;
        logic [COL_FIELDS-1:0] cols_q;

        assign cols_next   = ({COL_FIELDS{take_active}} & active_q[MEM_BITS-1:ROW_FIELDS])
            | ({COL_FIELDS{take_write}} & write_image[MEM_BITS-1:ROW_FIELDS])
            | ({COL_FIELDS{take_shift}} & shifted[mem*MEM_BITS+ROW_FIELDS+:COL_FIELDS]);

        mlb_clock_gate u_gate (
          .clk_i   (clk),
          .enable_i(cols_enable[mem]),
          .clk_o   (stage_clk)
        );

        always_ff @(posedge stage_clk) begin
          cols_q <= cols_next;
        end

        assign staging[mem*MEM_BITS+ROW_FIELDS+:COL_FIELDS] = cols_q;
      end

      // a clear opens the gate with both selects low and loads zeros
      assign active_next = ({MEM_BITS{take_fill}} & alloc_image) | ({MEM_BITS{take_copy}} & stage);

      mlb_clock_gate u_active_gate (
        .clk_i   (clk),
        .enable_i(active_enable[mem]),
        .clk_o   (active_clk)
      );

      always_ff @(posedge active_clk) begin
        active_q <= active_next;
      end

      assign active[mem*MEM_BITS+:MEM_BITS] = active_q;
      assign stage                          = staging[mem*MEM_BITS+:MEM_BITS];

      // ======================================================================
      // Register images and repair ports
      // ======================================================================
      for (genvar slot = 0; slot < ROWS_PER_REG; slot++) begin : g_row_read
        if (slot < SPARE_ROWS) begin : g_present
          assign rows_read[slot] = {
            stage[slot*ROW_BITS+ADDR_WIDTH],
            (ROW_ENTRY_WIDTH - 1)'(stage[slot*ROW_BITS+:ADDR_WIDTH])
          };
        end else begin : g_absent
          assign rows_read[slot] = '0;
        end
      end

      for (genvar slot = 0; slot < COLS_PER_REG; slot++) begin : g_col_read
        localparam int unsigned BASE = ROW_FIELDS + slot * COL_BITS;

        if (slot < SPARE_COLS) begin : g_present
          assign cols_read[slot] = {
            stage[BASE+INDEX_WIDTH], (COL_ENTRY_WIDTH - 1)'(stage[BASE+:INDEX_WIDTH])
          };
        end else begin : g_absent
          assign cols_read[slot] = '0;
        end
      end

      assign read_parts[mem*REG_DATA_WIDTH+:REG_DATA_WIDTH] =
          ({REG_DATA_WIDTH{register_hit[2*mem]}} & rows_read)
          | ({REG_DATA_WIDTH{register_hit[2*mem+1]}} & cols_read);

      if (SPARE_ROWS > 0) begin : g_rows
        for (genvar slot = 0; slot < SPARE_ROWS; slot++) begin : g_slot
          localparam int unsigned PORT = mem * SPARE_ROWS + slot;
          localparam int unsigned BASE = mem * MEM_BITS + slot * ROW_BITS;

          assign row_en[PORT]                          = active[BASE+ADDR_WIDTH];
          assign row_addr[PORT*ADDR_WIDTH+:ADDR_WIDTH] = active[BASE+:ADDR_WIDTH];
        end
      end else begin : g_no_rows
        assign row_en[mem]                          = 1'b0;
        assign row_addr[mem*ADDR_WIDTH+:ADDR_WIDTH] = '0;
      end

      if (SPARE_COLS > 0) begin : g_cols
        for (genvar slot = 0; slot < SPARE_COLS; slot++) begin : g_slot
          localparam int unsigned PORT = mem * SPARE_COLS + slot;
          localparam int unsigned BASE = mem * MEM_BITS + ROW_FIELDS + slot * COL_BITS;

          assign col_en[PORT] = active[BASE+INDEX_WIDTH];
          assign col_idx[PORT*BIT_INDEX_WIDTH+:BIT_INDEX_WIDTH] =
              BIT_INDEX_WIDTH'(active[BASE+:INDEX_WIDTH]);
        end
      end else begin : g_no_cols
        assign col_en[mem]                                   = 1'b0;
        assign col_idx[mem*BIT_INDEX_WIDTH+:BIT_INDEX_WIDTH] = '0;
      end
    end

    always_comb begin
      regs.rdata = '0;
      for (int mem = 0; mem < int'(NUM_MEMS); mem++) begin
        regs.rdata |= read_parts[mem*REG_DATA_WIDTH+:REG_DATA_WIDTH];
      end
    end

    assign repair_so = staging[0];
  end

endmodule

// ============================================================================
// Load control of the repair stages
// ============================================================================
// The control module shares the file of the stages it drives.
/* verilator lint_off DECLFILENAME */
module mlb_mbist_repair_ctrl
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS = 2
) (
  input logic rst_n,

  // register file and chain
  input logic                     repair_shift,
  input logic                     bist_active,
  input logic [MEM_INDEX_WIDTH:0] index,
  input logic                     write,
  input logic                     apply,

  // March engine
  input logic [MEM_INDEX_WIDTH-1:0] mem,
  input logic                       clear,
  input logic                       load,
  input logic                       commit,
  input logic                       restore,

  // load selects
  output logic take_active,
  output logic take_write,
  output logic take_shift,
  output logic take_fill,
  output logic take_copy,

  // register selects and clock gate enables
  output logic [2*NUM_MEMS-1:0] register_hit,
  output logic [  NUM_MEMS-1:0] rows_enable,
  output logic [  NUM_MEMS-1:0] cols_enable,
  output logic [  NUM_MEMS-1:0] active_enable
);

  logic shift;

  // ==========================================================================
  // Load selects
  // ==========================================================================
  // The clock gates pick the group that loads, so a select only names the
  // source and one select serves every memory. This holds because the
  // sources never meet. The engine strobes come one at a time and only while
  // the BIST runs, the register file refuses a write while the BIST runs or
  // the chain shifts, and an update or APPLY never meets an engine strobe.
  //
  // The stages have no reset branch. Every gate is open in reset and every
  // select is low, so each stage loads zeros. A reset branch would put a
  // second reset gate in front of every bit.
  assign shift       = repair_shift && !bist_active;
  assign take_active = rst_n && commit;
  assign take_write  = rst_n && write;
  assign take_shift  = rst_n && shift;
  assign take_fill   = rst_n && load;
  assign take_copy   = rst_n && !load && !clear;

  // ==========================================================================
  // Register selects and clock gate enables
  // ==========================================================================
  for (genvar register = 0; register < 2 * NUM_MEMS; register++) begin : g_register
    assign register_hit[register] = (index == (MEM_INDEX_WIDTH + 1)'(register));
  end

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    logic selected;
    logic stage_open;

    assign selected         = (mem == MEM_INDEX_WIDTH'(m));
    assign stage_open       = !rst_n || shift || (commit && selected);
    assign rows_enable[m]   = stage_open || (write && register_hit[2*m]);
    assign cols_enable[m]   = stage_open || (write && register_hit[2*m+1]);
    assign active_enable[m] = !rst_n || apply || ((clear || load || restore) && selected);
  end

endmodule
/* verilator lint_on DECLFILENAME */
