// ============================================================================
// mlb_sn_tb_mem.sv : behavioural memory with spares and fault injection
// ============================================================================

module mlb_sn_tb_mem #(
  parameter  int unsigned ADDR_WIDTH   = 10,
  parameter  int unsigned DATA_WIDTH   = 32,
  parameter  int unsigned READ_LATENCY = 1,
  parameter  int unsigned SPARE_ROWS   = 2,
  parameter  int unsigned SPARE_COLS   = 2,
  localparam int unsigned ROWS         = SPARE_ROWS > 0 ? SPARE_ROWS : 1,
  localparam int unsigned COLS         = SPARE_COLS > 0 ? SPARE_COLS : 1
) (
  input  logic                       clk,
  input  logic                       en,
  input  logic                       we,
  input  logic [     ADDR_WIDTH-1:0] addr,
  input  logic [     DATA_WIDTH-1:0] wdata,
  output logic [     DATA_WIDTH-1:0] rdata,
  input  logic [           ROWS-1:0] row_en,
  input  logic [ROWS*ADDR_WIDTH-1:0] row_addr,
  input  logic [           COLS-1:0] col_en,
  input  logic [         COLS*6-1:0] col_idx
);

  localparam int unsigned WORDS = 1 << ADDR_WIDTH;
  localparam int unsigned INDEX_WIDTH = 6;
  localparam int unsigned TARGETS = 2;
  localparam int ROW_SPARES = SPARE_ROWS;
  localparam int COL_SPARES = SPARE_COLS;

  // ==========================================================================
  // Fault table
  // ==========================================================================
  // The testbench writes these signals directly. Slot s of a field sits at
  // bits s*WIDTH, and the first matching slot wins where order matters.
  localparam int unsigned FAULT_SLOTS = 16;
  localparam int unsigned KIND_WIDTH = 3;
  localparam int unsigned REGION_WIDTH = 2;
  localparam int unsigned FAULT_ADDR_WIDTH = 14;
  localparam int unsigned VALUE_WIDTH = 2;

  localparam logic [KIND_WIDTH-1:0] KIND_STUCK = 3'd0;
  localparam logic [KIND_WIDTH-1:0] KIND_TRANSITION = 3'd1;
  localparam logic [KIND_WIDTH-1:0] KIND_COUPLING_INVERT = 3'd2;
  localparam logic [KIND_WIDTH-1:0] KIND_COUPLING_FORCE = 3'd3;
  localparam logic [KIND_WIDTH-1:0] KIND_DECODER_ALSO = 3'd4;
  localparam logic [KIND_WIDTH-1:0] KIND_DECODER_INSTEAD = 3'd5;

  localparam logic [REGION_WIDTH-1:0] REGION_ARRAY = 2'd0;
  localparam logic [REGION_WIDTH-1:0] REGION_ROW = 2'd1;
  localparam logic [REGION_WIDTH-1:0] REGION_COLUMN = 2'd2;

  logic        [                 FAULT_SLOTS-1:0] fault_enable;
  logic        [      FAULT_SLOTS*KIND_WIDTH-1:0] fault_kind;
  logic        [    FAULT_SLOTS*REGION_WIDTH-1:0] fault_region;
  logic        [FAULT_SLOTS*FAULT_ADDR_WIDTH-1:0] fault_addr;
  logic        [     FAULT_SLOTS*INDEX_WIDTH-1:0] fault_bit;
  logic        [FAULT_SLOTS*FAULT_ADDR_WIDTH-1:0] fault_agg_addr;
  logic        [     FAULT_SLOTS*INDEX_WIDTH-1:0] fault_agg_bit;
  logic        [     FAULT_SLOTS*VALUE_WIDTH-1:0] fault_value;

  // ==========================================================================
  // Storage and counters
  // ==========================================================================
  logic        [                  DATA_WIDTH-1:0] array              [       WORDS];
  logic        [                  DATA_WIDTH-1:0] row_cells          [        ROWS];
  logic        [                       WORDS-1:0] col_cells          [        COLS];

  logic        [                            31:0] cycle_count;
  logic        [                            31:0] request_count;
  logic        [                            31:0] last_request_cycle;

  logic        [                  DATA_WIDTH-1:0] read_word          [READ_LATENCY];
  logic                                           read_valid         [READ_LATENCY];
  logic        [                  DATA_WIDTH-1:0] noise;

  // Loop bounds held in variables keep Verilator from unrolling every bit
  // and slot loop in every instance, which made the harness slow to compile.
  int unsigned                                    slot_count;
  int unsigned                                    bit_count;

  // Random contents, so that no test leans on a cleared array
  initial begin
    slot_count         = FAULT_SLOTS;
    bit_count          = DATA_WIDTH;
    fault_enable       = '0;
    cycle_count        = '0;
    request_count      = '0;
    last_request_cycle = '0;
    for (int word = 0; word < WORDS; word++) begin
      array[word] = DATA_WIDTH'({$urandom, $urandom});
    end
    for (int spare = 0; spare < ROWS; spare++) begin
      row_cells[spare] = DATA_WIDTH'({$urandom, $urandom});
    end
    for (int spare = 0; spare < COLS; spare++) begin
      for (int word = 0; word < WORDS; word++) begin
        col_cells[spare][word] = 1'($urandom);
      end
    end
  end

  // ==========================================================================
  // Fault table fields
  // ==========================================================================
  function automatic logic [KIND_WIDTH-1:0] kind_of(input int unsigned slot);
    return fault_kind[slot*KIND_WIDTH+:KIND_WIDTH];
  endfunction

  // value bit 0 is the stuck, blocked or forced value, bit 1 the aggressor's new value
  function automatic logic cell_value_of(input int unsigned slot);
    return fault_value[slot*VALUE_WIDTH];
  endfunction

  function automatic logic aggressor_value_of(input int unsigned slot);
    return fault_value[slot*VALUE_WIDTH+1];
  endfunction

  function automatic int unsigned addr_of(input int unsigned slot);
    return int'(fault_addr[slot*FAULT_ADDR_WIDTH+:FAULT_ADDR_WIDTH]);
  endfunction

  function automatic int unsigned agg_addr_of(input int unsigned slot);
    return int'(fault_agg_addr[slot*FAULT_ADDR_WIDTH+:FAULT_ADDR_WIDTH]);
  endfunction

  function automatic int unsigned agg_bit_of(input int unsigned slot);
    return int'(fault_agg_bit[slot*INDEX_WIDTH+:INDEX_WIDTH]);
  endfunction

  function automatic logic at_cell(input int unsigned slot, input logic [REGION_WIDTH-1:0] region,
                                   input int unsigned index, input int unsigned position);
    return fault_enable[slot] && fault_region[slot*REGION_WIDTH+:REGION_WIDTH] == region &&
        addr_of(slot) == index && int'(fault_bit[slot*INDEX_WIDTH+:INDEX_WIDTH]) == position;
  endfunction

  // ==========================================================================
  // Cells
  // ==========================================================================
  // A cell is (region, index, position): array (word, bit), spare row
  // (spare, bit) or spare column (address, spare).
  function automatic logic cell_get(input logic [REGION_WIDTH-1:0] region, input int unsigned index,
                                    input int unsigned position);
    case (region)
      REGION_ARRAY: return array[index][position];
      REGION_ROW:   return row_cells[index][position];
      default:      return col_cells[position][index];
    endcase
  endfunction

  task automatic cell_set(input logic [REGION_WIDTH-1:0] region, input int unsigned index,
                          input int unsigned position, input logic value);
    case (region)
      REGION_ARRAY: array[index][position] = value;
      REGION_ROW:   row_cells[index][position] = value;
      default:      col_cells[position][index] = value;
    endcase
  endtask

  function automatic logic cell_read(input logic [REGION_WIDTH-1:0] region,
                                     input int unsigned index, input int unsigned position);
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      if (at_cell(slot, region, index, position) && kind_of(slot) == KIND_STUCK) begin
        return cell_value_of(slot);
      end
    end
    return cell_get(region, index, position);
  endfunction

  function automatic logic write_blocked(input logic [REGION_WIDTH-1:0] region,
                                         input int unsigned index, input int unsigned position,
                                         input logic value);
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      if (at_cell(
              slot, region, index, position
          ) && kind_of(
              slot
          ) == KIND_TRANSITION && cell_value_of(
              slot
          ) == value) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Repair mapping and decoder
  // ==========================================================================
  // The lowest matching spare wins. A spare column takes its bit also in a
  // word that a spare row replaces.
  function automatic int row_hit(input logic [ADDR_WIDTH-1:0] address);
    for (int spare = 0; spare < ROW_SPARES; spare++) begin
      if (row_en[spare] && row_addr[spare*ADDR_WIDTH+:ADDR_WIDTH] == address) begin
        return spare;
      end
    end
    return -1;
  endfunction

  function automatic int col_hit(input int unsigned position);
    for (int spare = 0; spare < COL_SPARES; spare++) begin
      if (col_en[spare] && int'(col_idx[spare*INDEX_WIDTH+:INDEX_WIDTH]) == position) begin
        return spare;
      end
    end
    return -1;
  endfunction

  function automatic void decode(input logic [ADDR_WIDTH-1:0] address,
                                 output int unsigned words[TARGETS], output int unsigned count,
                                 output logic wired_or);
    words[0] = int'(address);
    words[1] = 0;
    count    = 1;
    wired_or = 1'b0;
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      if (fault_enable[slot] && addr_of(slot) == int'(address)) begin
        if (kind_of(slot) == KIND_DECODER_INSTEAD) begin
          words[0] = agg_addr_of(slot);
          return;
        end
        if (kind_of(slot) == KIND_DECODER_ALSO) begin
          words[1] = agg_addr_of(slot);
          count    = 2;
          wired_or = cell_value_of(slot);
          return;
        end
      end
    end
  endfunction

  function automatic void locate(input logic [ADDR_WIDTH-1:0] address, input int unsigned position,
                                 input int row, input int unsigned word,
                                 output logic [REGION_WIDTH-1:0] region, output int unsigned index,
                                 output int unsigned spot);
    int column;
    column = col_hit(position);
    if (column >= 0) begin
      region = REGION_COLUMN;
      index  = int'(address);
      spot   = column;
    end else if (row >= 0) begin
      region = REGION_ROW;
      index  = row;
      spot   = position;
    end else begin
      region = REGION_ARRAY;
      index  = word;
      spot   = position;
    end
  endfunction

  // ==========================================================================
  // Accesses
  // ==========================================================================
  task automatic write_word(input logic [ADDR_WIDTH-1:0] address,
                            input logic [DATA_WIDTH-1:0] data);
    int                             row;
    int unsigned                    words     [TARGETS];
    int unsigned                    count;
    logic                           wired_or;
    logic        [REGION_WIDTH-1:0] region;
    int unsigned                    index;
    int unsigned                    spot;
    logic                           old_value;
    logic                           new_value;
    logic        [  DATA_WIDTH-1:0] rose      [TARGETS];
    logic        [  DATA_WIDTH-1:0] fell      [TARGETS];

    row = row_hit(address);
    if (row >= 0) begin
      words[0] = 0;
      count    = 1;
    end else begin
      decode(address, words, count, wired_or);
    end

    // Cells, transitions of array cells kept per target
    for (int unsigned target = 0; target < count; target++) begin
      rose[target] = '0;
      fell[target] = '0;
      for (int unsigned position = 0; position < bit_count; position++) begin
        locate(address, position, row, words[target], region, index, spot);
        old_value = cell_get(region, index, spot);
        new_value = data[position];
        if (new_value != old_value && write_blocked(region, index, spot, new_value)) begin
          new_value = old_value;
        end
        cell_set(region, index, spot, new_value);
        if (region == REGION_ARRAY && new_value != old_value) begin
          rose[target][position] = new_value;
          fell[target][position] = !new_value;
        end
      end
    end

    // Coupling after the whole word, with no cascade
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      if (fault_enable[slot] && (kind_of(
              slot
          ) == KIND_COUPLING_INVERT || kind_of(
              slot
          ) == KIND_COUPLING_FORCE)) begin
        for (int unsigned target = 0; target < count; target++) begin
          if (row < 0 && words[target] == agg_addr_of(
                  slot
              ) && agg_bit_of(
                  slot
              ) < DATA_WIDTH && (aggressor_value_of(
                  slot
              ) ? rose[target][agg_bit_of(
                  slot
              )] : fell[target][agg_bit_of(
                  slot
              )])) begin
            region = fault_region[slot*REGION_WIDTH+:REGION_WIDTH];
            index  = addr_of(slot);
            spot   = int'(fault_bit[slot*INDEX_WIDTH+:INDEX_WIDTH]);
            if (kind_of(slot) == KIND_COUPLING_INVERT) begin
              cell_set(region, index, spot, !cell_get(region, index, spot));
            end else begin
              cell_set(region, index, spot, cell_value_of(slot));
            end
          end
        end
      end
    end
  endtask

  function automatic logic [DATA_WIDTH-1:0] read_at(input logic [ADDR_WIDTH-1:0] address);
    int                             row;
    int unsigned                    words    [TARGETS];
    int unsigned                    count;
    logic                           wired_or;
    logic        [REGION_WIDTH-1:0] region;
    int unsigned                    index;
    int unsigned                    spot;
    logic        [  DATA_WIDTH-1:0] result;
    logic                           value;

    row      = row_hit(address);
    wired_or = 1'b0;
    if (row >= 0) begin
      words[0] = 0;
      count    = 1;
    end else begin
      decode(address, words, count, wired_or);
    end

    // A word read twice combines by wired AND, or by OR
    for (int unsigned position = 0; position < bit_count; position++) begin
      locate(address, position, row, words[0], region, index, spot);
      value = cell_read(region, index, spot);
      if (count == TARGETS) begin
        locate(address, position, row, words[1], region, index, spot);
        value = wired_or ? value | cell_read(region, index, spot) :
            value & cell_read(region, index, spot);
      end
      result[position] = value;
    end
    return result;
  endfunction

  // ==========================================================================
  // Request port
  // ==========================================================================
  // Read data is valid only in its own cycle and is noise otherwise, so a
  // sample taken one edge early or late sees wrong data.
  always @(posedge clk) begin
    cycle_count   <= cycle_count + 1;
    noise         <= DATA_WIDTH'({$urandom, $urandom});
    read_valid[0] <= 1'b0;
    if (en) begin
      request_count      <= request_count + 1;
      last_request_cycle <= cycle_count;
      if (we) begin
        write_word(addr, wdata);
      end else begin
        read_valid[0] <= 1'b1;
        read_word[0]  <= read_at(addr);
      end
    end
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      read_valid[stage] <= read_valid[stage-1];
      read_word[stage]  <= read_word[stage-1];
    end
  end

  assign rdata = read_valid[READ_LATENCY-1] ? read_word[READ_LATENCY-1] : noise;

endmodule
