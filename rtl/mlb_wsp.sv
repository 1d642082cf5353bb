// ============================================================================
// mlb_wsp.sv : 1500 serial port, WIR and register access
// ============================================================================

module mlb_wsp
  import mlb_pkg::*;
#(
  parameter bit PAR_PORT_EN = 1'b1
) (
  input  logic           wrck,
  // WRSTN is both a synchronous reset and the asynchronous clear of the
  // mode and request flops.
  /* verilator lint_off SYNCASYNCNET */
  input  logic           wrstn,
  /* verilator lint_on SYNCASYNCNET */
  input  logic           select_wir,
  input  logic           shift_wr,
  input  logic           capture_wr,
  input  logic           update_wr,
  input  logic           wsi,
  output logic           wso,
         mlb_wrap_if.wsp wrap,
         mlb_racc_if.wsp racc
);

  // ==========================================================================
  // Operation decode
  // ==========================================================================
  logic shift_op;
  logic update_op;

  // capture over shift over update
  assign shift_op  = shift_wr & ~capture_wr;
  assign update_op = update_wr & ~shift_wr & ~capture_wr;

  // ==========================================================================
  // Instruction register
  // ==========================================================================
  typedef struct packed {
    logic extest_in;
    logic extest_out;
    logic safe;
    logic wbr_select;
    logic wbr_parallel;
    logic racc_select;
  } mode_t;

  logic  [WIR_WIDTH-1:0] wir;
  logic                  wir_update;
  mode_t                 mode_next;
  mode_t                 mode;

  // The shift stage also clears without a clock. Otherwise an UpdateWR as
  // the first WRCK edge after key-on would decode its power-up value.
  always_ff @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wir <= WIR_BYPASS;
    end else if (select_wir && capture_wr) begin
      wir <= WIR_CAPTURE_VALUE;
    end else if (select_wir && shift_wr) begin
      wir <= {wsi, wir[WIR_WIDTH-1:1]};
    end
  end

  assign wir_update = select_wir & update_op;

  // opcode decode
  always_comb begin
    mode_next = '0;
    case (wir)
      WIR_PRELOAD: begin
        mode_next.wbr_select = 1'b1;
      end
      WIR_EXTEST_IN: begin
        mode_next.wbr_select = 1'b1;
        mode_next.extest_in  = 1'b1;
      end
      WIR_EXTEST_OUT: begin
        mode_next.wbr_select = 1'b1;
        mode_next.extest_out = 1'b1;
      end
      WIR_EXTEST_IN_PAR: begin
        mode_next.wbr_select   = PAR_PORT_EN;
        mode_next.wbr_parallel = PAR_PORT_EN;
        mode_next.extest_in    = PAR_PORT_EN;
      end
      WIR_EXTEST_OUT_PAR: begin
        mode_next.wbr_select   = PAR_PORT_EN;
        mode_next.wbr_parallel = PAR_PORT_EN;
        mode_next.extest_out   = PAR_PORT_EN;
      end
      WIR_REG_ACCESS: begin
        mode_next.racc_select = 1'b1;
      end
      WIR_ISOLATE_BYPASS: begin
        mode_next.safe = 1'b1;
      end
      default: begin
        mode_next = '0;
      end
    endcase
  end

  // Mode flops clear asynchronously on WRSTN because WRCK may never run at
  // key-on, and the wrapper must be transparent without it.
  always_ff @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      mode <= '0;
    end else if (wir_update) begin
      mode <= mode_next;
    end
  end

  assign wrap.extest_in    = mode.extest_in;
  assign wrap.extest_out   = mode.extest_out;
  assign wrap.safe         = mode.safe;
  assign wrap.wbr_select   = mode.wbr_select;
  assign wrap.wbr_parallel = mode.wbr_parallel;

  // ==========================================================================
  // Data register controls
  // ==========================================================================
  logic wbr_dr;
  logic racc_dr;

  assign wbr_dr           = ~select_wir & mode.wbr_select;
  assign racc_dr          = ~select_wir & mode.racc_select;

  assign wrap.wbr_capture = wbr_dr & capture_wr;
  assign wrap.wbr_shift   = wbr_dr & shift_op;
  assign wrap.wbr_update  = wbr_dr & update_op;
  assign wrap.wbr_si      = wsi;

  // bypass register, also selected under the parallel instructions
  logic wby_dr;
  logic wby;

  assign wby_dr = ~select_wir & ~mode.racc_select & (~mode.wbr_select | mode.wbr_parallel);

  always_ff @(posedge wrck) begin
    if (!wrstn || (wby_dr && capture_wr)) begin
      wby <= 1'b0;
    end else if (wby_dr && shift_wr) begin
      wby <= wsi;
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  logic                  ack_sync;
  logic                  busy;
  logic                  accept;
  logic                  done;
  logic                  error;
  logic                  overrun;
  logic [RACC_WIDTH-1:0] racc_shift;
  logic [RACC_WIDTH-1:0] racc_status;

  mlb_sync u_ack_sync (
    .clk    (wrck),
    .rst_n  (wrstn),
    .async_i(racc.ack),
    .sync_o (ack_sync)
  );

  assign busy   = racc.req | ack_sync;
  assign accept = racc_dr & update_op & ~busy;

  // Read data and error are held by the clk side while ack is high and
  // until the next request, so they are sampled without a synchronizer.
  always_comb begin
    racc_status                            = '0;
    racc_status[RACC_DATA_LSB+:DATA_WIDTH] = done ? racc.rdata : '0;
    racc_status[RACC_BUSY_BIT]             = busy;
    racc_status[RACC_DONE_BIT]             = done;
    racc_status[RACC_ERROR_BIT]            = error;
    racc_status[RACC_OVERRUN_BIT]          = overrun;
  end

  // frame shift register
  logic racc_enable;
  logic racc_clk;

  assign racc_enable = ~wrstn | (racc_dr & (capture_wr | shift_wr));

  mlb_clock_gate u_racc_gate (
    .clk_i   (wrck),
    .enable_i(racc_enable),
    .clk_o   (racc_clk)
  );

  always_ff @(posedge racc_clk) begin
    if (!wrstn) begin
      racc_shift <= '0;
    end else if (capture_wr) begin
      racc_shift <= racc_status;
    end else begin
      racc_shift <= {wsi, racc_shift[RACC_WIDTH-1:1]};
    end
  end

  // Request stage has no reset. It is loaded only while idle and is held
  // for the whole handshake.
  logic request_clk;

  mlb_clock_gate u_request_gate (
    .clk_i   (wrck),
    .enable_i(accept),
    .clk_o   (request_clk)
  );

  always_ff @(posedge request_clk) begin
    racc.write <= racc_shift[RACC_WRITE_BIT];
    racc.addr  <= racc_shift[RACC_ADDR_LSB+:WORD_ADDR_WIDTH];
    racc.wdata <= racc_shift[RACC_DATA_LSB+:DATA_WIDTH];
  end

  // Request clears asynchronously on WRSTN because WRCK may never run at
  // key-on, and the clk side must never see a request from power-up.
  always_ff @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      racc.req <= 1'b0;
    end else if (accept) begin
      racc.req <= 1'b1;
    end else if (ack_sync) begin
      racc.req <= 1'b0;
    end
  end

  // completion flags
  always_ff @(posedge wrck) begin
    if (!wrstn || accept) begin
      done    <= 1'b0;
      error   <= 1'b0;
      overrun <= 1'b0;
    end else begin
      if (racc.req && ack_sync) begin
        done  <= 1'b1;
        error <= racc.error;
      end
      if (racc_dr && update_op) begin
        overrun <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Serial output
  // ==========================================================================
  always_comb begin
    if (select_wir) begin
      wso = wir[0];
    end else if (mode.racc_select) begin
      wso = racc_shift[0];
    end else if (wby_dr) begin
      wso = wby;
    end else begin
      wso = wrap.wbr_so;
    end
  end

endmodule
