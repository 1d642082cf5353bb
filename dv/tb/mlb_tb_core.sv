// ============================================================================
// mlb_tb_core.sv : scan-testable multiply-accumulate testbench core
// ============================================================================

module mlb_tb_core #(
  parameter int unsigned NUM_CHAINS   = 8,
  parameter int unsigned CHAIN_LENGTH = 16,
  parameter int unsigned WIDTH        = 16,
  parameter int unsigned NUM_FUNC_IN  = 32,
  parameter int unsigned NUM_FUNC_OUT = 32
) (
  input  logic                    clk,
  input  logic                    rst,
  input  logic                    scan_en,
  input  logic [  NUM_CHAINS-1:0] scan_in,
  output logic [  NUM_CHAINS-1:0] scan_out,
  input  logic [ NUM_FUNC_IN-1:0] func_in,
  output logic [NUM_FUNC_OUT-1:0] func_out,
  input  logic [             1:0] x_source,
  input  logic                    fault_enable,
  input  logic [             6:0] fault_chain,
  input  logic [            10:0] fault_cell,
  input  logic                    fault_value
);

  // ==========================================================================
  // Cell layout
  // ==========================================================================
  // Flop f is cell f / NUM_CHAINS of chain f % NUM_CHAINS, cell 0 next to
  // scan_in. Flops in order: a, b, p, acc (LSB first), x0, x1, then pad
  // cells that hold their own value. Operand a takes func_in[W-1:0] and b
  // takes func_in[2W-1:W], with inputs at or above NUM_FUNC_IN read as zero.
  // func_out is acc, zero-extended or truncated to NUM_FUNC_OUT.
  localparam int unsigned PRODUCT_WIDTH = 2 * WIDTH;
  localparam int unsigned OPERAND_WIDTH = 2 * WIDTH;
  localparam int unsigned NUM_CELLS = NUM_CHAINS * CHAIN_LENGTH;
  localparam int unsigned NUM_USED = 6 * WIDTH + 2;
  localparam int unsigned A_LSB = 0;
  localparam int unsigned B_LSB = WIDTH;
  localparam int unsigned P_LSB = 2 * WIDTH;
  localparam int unsigned ACC_LSB = 4 * WIDTH;
  localparam int unsigned X0_INDEX = 6 * WIDTH;
  localparam int unsigned X1_INDEX = 6 * WIDTH + 1;
  localparam int unsigned TAIL_LSB = (CHAIN_LENGTH - 1) * NUM_CHAINS;
  localparam int unsigned CHAIN_WIDTH = 7;
  localparam int unsigned CELL_WIDTH = 11;
  localparam int unsigned FAULT_INDEX_WIDTH = CHAIN_WIDTH + CELL_WIDTH;

  if (NUM_CELLS < NUM_USED) begin : g_size_check
    $error("mlb_tb_core: NUM_CHAINS * CHAIN_LENGTH is below 6 * WIDTH + 2");
  end

  logic [        NUM_CELLS-1:0] cell_q;
  logic [        NUM_CELLS-1:0] shift_d;
  logic [        NUM_CELLS-1:0] capture_d;
  logic [        NUM_CELLS-1:0] fault_hit;
  logic [        NUM_CELLS-1:0] load_d;
  logic                         fault_valid;
  logic [FAULT_INDEX_WIDTH-1:0] fault_index;

  logic [            WIDTH-1:0] a_q;
  logic [            WIDTH-1:0] b_q;
  logic [    PRODUCT_WIDTH-1:0] p_q;
  logic [    PRODUCT_WIDTH-1:0] acc_q;
  logic [    OPERAND_WIDTH-1:0] operands;
  logic [    PRODUCT_WIDTH-1:0] product_d;
  logic [    PRODUCT_WIDTH-1:0] sum_d;

  assign a_q   = cell_q[A_LSB+:WIDTH];
  assign b_q   = cell_q[B_LSB+:WIDTH];
  assign p_q   = cell_q[P_LSB+:PRODUCT_WIDTH];
  assign acc_q = cell_q[ACC_LSB+:PRODUCT_WIDTH];

  // ==========================================================================
  // Operand inputs
  // ==========================================================================
  if (NUM_FUNC_IN >= OPERAND_WIDTH) begin : g_operands_full
    assign operands = func_in[OPERAND_WIDTH-1:0];
    if (NUM_FUNC_IN > OPERAND_WIDTH) begin : g_unused_in
      logic unused_func_in;
      // upper inputs have no load in this core
      assign unused_func_in = ^func_in[NUM_FUNC_IN-1:OPERAND_WIDTH];
    end
  end else begin : g_operands_short
    assign operands = {{(OPERAND_WIDTH - NUM_FUNC_IN) {1'b0}}, func_in};
  end

  // ==========================================================================
  // Multiply-accumulate
  // ==========================================================================
  assign product_d                         = PRODUCT_WIDTH'(a_q) * PRODUCT_WIDTH'(b_q);
  assign sum_d                             = acc_q + p_q;

  assign capture_d[A_LSB+:WIDTH]           = operands[WIDTH-1:0];
  assign capture_d[B_LSB+:WIDTH]           = operands[OPERAND_WIDTH-1:WIDTH];
  assign capture_d[P_LSB+:PRODUCT_WIDTH]   = product_d;
  assign capture_d[ACC_LSB+:PRODUCT_WIDTH] = sum_d;
  assign capture_d[X0_INDEX]               = x_source[0];
  assign capture_d[X1_INDEX]               = x_source[1];

  if (NUM_CELLS > NUM_USED) begin : g_pad
    assign capture_d[NUM_CELLS-1:NUM_USED] = cell_q[NUM_CELLS-1:NUM_USED];
  end

  // ==========================================================================
  // Scan path and fault injection
  // ==========================================================================
  // Shift moves every row of cells one cell towards scan_out.
  if (CHAIN_LENGTH > 1) begin : g_shift_rows
    assign shift_d = {cell_q[NUM_CELLS-NUM_CHAINS-1:0], scan_in};
  end else begin : g_shift_single
    assign shift_d = scan_in;
  end

  // A fault address outside the array hits no cell.
  assign fault_valid = fault_enable
                    && (32'(fault_chain) < NUM_CHAINS)
                    && (32'(fault_cell) < CHAIN_LENGTH);
  assign fault_index = FAULT_INDEX_WIDTH'(fault_cell) * FAULT_INDEX_WIDTH'(NUM_CHAINS)
                     + FAULT_INDEX_WIDTH'(fault_chain);
  assign fault_hit = fault_valid ? NUM_CELLS'(1) << fault_index : NUM_CELLS'(0);
  assign load_d = fault_value ? capture_d | fault_hit : capture_d & ~fault_hit;

  always_ff @(posedge clk) begin
    if (rst) begin
      cell_q <= NUM_CELLS'(0);
    end else if (scan_en) begin
      cell_q <= shift_d;
    end else begin
      cell_q <= load_d;
    end
  end

  assign scan_out = cell_q[TAIL_LSB+:NUM_CHAINS];

  // ==========================================================================
  // Functional output
  // ==========================================================================
  if (NUM_FUNC_OUT > PRODUCT_WIDTH) begin : g_out_wide
    assign func_out = {{(NUM_FUNC_OUT - PRODUCT_WIDTH) {1'b0}}, acc_q};
  end else begin : g_out_narrow
    assign func_out = acc_q[NUM_FUNC_OUT-1:0];
  end

endmodule
