// ============================================================================
// mlb_mbist_tb.sv : March engine, collars and memories unit harness
// ============================================================================

module mlb_mbist_tb
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS     = 2,
  parameter int unsigned ADDR_WIDTH   = 10,
  parameter int unsigned DATA_WIDTH   = 32,
  parameter int unsigned READ_LATENCY = 1
) (
  input logic clk,
  input logic rst_n,
  input logic hold,

  // register file stand-in
  input  logic                                     start,
  input  logic                                     abort,
  input  logic [                     MAX_MEMS-1:0] select,
  input  logic [                              1:0] background,
  input  logic                                     repair_en,
  input  logic [   NUM_ELEMENTS*ELEMENT_WIDTH-1:0] march,
  output logic                                     done,
  output logic [        MAX_MEMS*RESULT_WIDTH-1:0] result,
  output logic                                     first_valid,
  output logic [              MEM_INDEX_WIDTH-1:0] first_mem,
  output logic [               MAX_ADDR_WIDTH-1:0] first_addr,
  output logic [               MAX_DATA_WIDTH-1:0] first_bits,
  output logic [MAX_MEMS*MEM_FAIL_COUNT_WIDTH-1:0] fail_count,

  // analysis stand-in
  input  logic                       ra_done,
  input  logic                       ra_repairable,
  output logic                       ra_pass_start,
  output logic                       ra_pass_end,
  output logic [MEM_INDEX_WIDTH-1:0] ra_mem,
  output logic                       ra_fail_valid,
  output logic [     ADDR_WIDTH-1:0] ra_fail_addr,
  output logic [     DATA_WIDTH-1:0] ra_fail_bits,
  output logic                       ra_clear,
  output logic                       ra_load,
  output logic                       ra_commit,
  output logic                       ra_restore,

  // compare strobe, observed
  output logic                       cmp_valid,
  output logic [MEM_INDEX_WIDTH-1:0] cmp_sel,
  output logic [     DATA_WIDTH-1:0] expected,

  // functional side
  input  logic [           NUM_MEMS-1:0] func_en,
  input  logic [           NUM_MEMS-1:0] func_we,
  input  logic [NUM_MEMS*ADDR_WIDTH-1:0] func_addr,
  input  logic [NUM_MEMS*DATA_WIDTH-1:0] func_wdata,
  output logic [NUM_MEMS*DATA_WIDTH-1:0] func_rdata,

  // memory side, observed
  output logic [           NUM_MEMS-1:0] mem_en,
  output logic [           NUM_MEMS-1:0] mem_we,
  output logic [NUM_MEMS*ADDR_WIDTH-1:0] mem_addr,
  output logic [NUM_MEMS*DATA_WIDTH-1:0] mem_wdata,
  output logic [NUM_MEMS*DATA_WIDTH-1:0] mem_rdata,
  output logic                           activity,

  // fault injection, into memory fault_mem
  input logic                       wipe,
  input logic [MEM_INDEX_WIDTH-1:0] fault_mem,
  input logic                       stuck_en,
  input logic [     ADDR_WIDTH-1:0] stuck_addr,
  input logic [BIT_INDEX_WIDTH-1:0] stuck_bit,
  input logic                       stuck_value,
  input logic                       couple_en,
  input logic [     ADDR_WIDTH-1:0] couple_aggressor_addr,
  input logic [BIT_INDEX_WIDTH-1:0] couple_aggressor_bit,
  input logic                       couple_rise,
  input logic [     ADDR_WIDTH-1:0] couple_victim_addr,
  input logic [BIT_INDEX_WIDTH-1:0] couple_victim_bit,
  input logic                       couple_value
);

  mlb_mbist_if #(
    .NUM_MEMS  (NUM_MEMS),
    .ADDR_WIDTH(ADDR_WIDTH),
    .DATA_WIDTH(DATA_WIDTH)
  ) mbist_if ();
  mlb_sn_cfg_if cfg_if ();

  mlb_mbist_mem_if #(
    .NUM_MEMS  (NUM_MEMS),
    .ADDR_WIDTH(ADDR_WIDTH),
    .DATA_WIDTH(DATA_WIDTH)
  ) mem_if ();

  mlb_mbist_ra_if #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .DATA_WIDTH(DATA_WIDTH)
  ) ra_if ();

  // ==========================================================================
  // Register file and analysis stand-ins
  // ==========================================================================
  assign cfg_if.hold          = hold;
  assign cfg_if.scan_active   = 1'b0;
  assign cfg_if.scan_enabled  = 1'b0;
  assign cfg_if.clear         = 1'b0;
  assign cfg_if.mode          = 1'b0;
  assign cfg_if.settle        = '0;
  assign cfg_if.slice_offset  = '0;
  assign cfg_if.busy          = 1'b0;
  assign cfg_if.fail_event    = 1'b0;
  assign cfg_if.overrun_event = 1'b0;
  assign cfg_if.packets       = '0;
  assign cfg_if.fail_count    = '0;
  assign cfg_if.first_fail    = '0;
  assign cfg_if.fail_channels = '0;

  assign mbist_if.start       = start;
  assign mbist_if.abort       = abort;
  assign mbist_if.select      = select[NUM_MEMS-1:0];
  assign mbist_if.background  = background;
  assign mbist_if.repair_en   = repair_en;
  assign mbist_if.march       = march;
  assign done                 = mbist_if.done;
  assign result               = (MAX_MEMS * RESULT_WIDTH)'(mbist_if.result);
  assign first_valid          = mbist_if.first_valid;
  assign first_mem            = mbist_if.first_mem;
  assign first_addr           = MAX_ADDR_WIDTH'(mbist_if.first_addr);
  assign first_bits           = MAX_DATA_WIDTH'(mbist_if.first_bits);
  assign fail_count           = (MAX_MEMS * MEM_FAIL_COUNT_WIDTH)'(mbist_if.fail_count);

  assign ra_if.done           = ra_done;
  assign ra_if.repairable     = ra_repairable;
  assign ra_if.row_enable     = '0;
  assign ra_if.row_addr       = '{default: '0};
  assign ra_if.col_enable     = '0;
  assign ra_if.col_index      = '{default: '0};
  assign ra_pass_start        = ra_if.pass_start;
  assign ra_pass_end          = ra_if.pass_end;
  assign ra_mem               = ra_if.mem;
  assign ra_fail_valid        = ra_if.fail_valid;
  assign ra_fail_addr         = ra_if.fail_addr;
  assign ra_fail_bits         = ra_if.fail_bits;
  assign ra_clear             = ra_if.clear;
  assign ra_load              = ra_if.load;
  assign ra_commit            = ra_if.commit;
  assign ra_restore           = ra_if.restore;

  assign cmp_valid            = mem_if.cmp_valid;
  assign cmp_sel              = mem_if.cmp_sel;
  for (genvar b = 0; b < DATA_WIDTH; b++) begin : g_expected
    assign expected[b] = mem_if.expected_pattern[b%2];
  end

  // one flag for the testbench to poll every cycle
  assign activity = (|mem_en) || ra_pass_start || ra_pass_end || ra_fail_valid || ra_clear
                    || ra_load || ra_commit || ra_restore || done || cmp_valid;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  mlb_mbist_seq #(
    .NUM_MEMS    (NUM_MEMS),
    .ADDR_WIDTH  (ADDR_WIDTH),
    .DATA_WIDTH  (DATA_WIDTH),
    .READ_LATENCY(READ_LATENCY)
  ) u_seq (
    .clk  (clk),
    .rst_n(rst_n),
    .mbist(mbist_if.seq),
    .mem  (mem_if.seq),
    .ra   (ra_if.seq)
  );

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_memory
    localparam logic [MEM_INDEX_WIDTH-1:0] SELF = MEM_INDEX_WIDTH'(m);

    mlb_mbist_collar #(
      .INDEX       (m),
      .NUM_MEMS    (NUM_MEMS),
      .ADDR_WIDTH  (ADDR_WIDTH),
      .DATA_WIDTH  (DATA_WIDTH),
      .READ_LATENCY(READ_LATENCY)
    ) u_collar (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_if.collar),
      .mem       (mem_if.collar),
      .func_en   (func_en[m]),
      .func_we   (func_we[m]),
      .func_addr (func_addr[m*ADDR_WIDTH+:ADDR_WIDTH]),
      .func_wdata(func_wdata[m*DATA_WIDTH+:DATA_WIDTH]),
      .func_rdata(func_rdata[m*DATA_WIDTH+:DATA_WIDTH]),
      .mem_en    (mem_en[m]),
      .mem_we    (mem_we[m]),
      .mem_addr  (mem_addr[m*ADDR_WIDTH+:ADDR_WIDTH]),
      .mem_wdata (mem_wdata[m*DATA_WIDTH+:DATA_WIDTH]),
      .mem_rdata (mem_rdata[m*DATA_WIDTH+:DATA_WIDTH]),
      .read_data (mem_if.read_data[m])
    );

    mlb_mbist_tb_mem #(
      .ADDR_WIDTH  (ADDR_WIDTH),
      .DATA_WIDTH  (DATA_WIDTH),
      .READ_LATENCY(READ_LATENCY)
    ) u_mem (
      .clk                  (clk),
      .en                   (mem_en[m]),
      .we                   (mem_we[m]),
      .addr                 (mem_addr[m*ADDR_WIDTH+:ADDR_WIDTH]),
      .wdata                (mem_wdata[m*DATA_WIDTH+:DATA_WIDTH]),
      .rdata                (mem_rdata[m*DATA_WIDTH+:DATA_WIDTH]),
      .wipe                 (wipe),
      .stuck_en             (stuck_en && fault_mem == SELF),
      .stuck_addr           (stuck_addr),
      .stuck_bit            (stuck_bit),
      .stuck_value          (stuck_value),
      .couple_en            (couple_en && fault_mem == SELF),
      .couple_aggressor_addr(couple_aggressor_addr),
      .couple_aggressor_bit (couple_aggressor_bit),
      .couple_rise          (couple_rise),
      .couple_victim_addr   (couple_victim_addr),
      .couple_victim_bit    (couple_victim_bit),
      .couple_value         (couple_value)
    );
  end

endmodule
