// ============================================================================
// mlb_sn_regs_chk.sv : core handshake and refusal assertions
// ============================================================================

module mlb_sn_regs_chk
  import mlb_sn_pkg::*;
#(
  parameter int unsigned NUM_MEMS = 2
) (
  input logic clk,
  input logic rst_n,

  // handshakes, acknowledges as synchronized
  input logic quiesce_req,
  input logic quiesce_ack_sync,
  input logic core_reset_req,
  input logic reset_ack_sync,
  input logic hold,
  input logic scan_active,
  input logic scan_mode,
  input logic busy,
  input logic repair_update,
  input logic repair_wait,

  // requests from the link
  input logic                      rd_req,
  input logic                      wr_req,
  input logic [REG_ADDR_WIDTH-1:0] addr,
  input logic [REG_DATA_WIDTH-1:0] wdata,
  input logic                      mapped,
  input logic                      refused,
  input logic [REG_DATA_WIDTH-1:0] rdata,
  input logic                      overflow,

  // stored state
  input logic                                                        scan_enable,
  input logic                                                        scan_enabled,
  input logic                                                        scan_ready,
  input logic [SLICE_OFFSET_WIDTH+PACKET_WORDS_WIDTH+SETTLE_WIDTH:0] scan_fields,
  input logic [                                                 6:0] mbist_fields,
  input logic [                      NUM_ELEMENTS*ELEMENT_WIDTH-1:0] march,
  input logic                                                        status_overflow,
  input logic                                                        status_bist_done,
  input logic                                                        status_repair_stray,

  // scan host events
  input logic overrun_event,

  // strobes
  input logic clear,
  input logic mbist_start,
  input logic mbist_abort,
  input logic mbist_active,
  input logic mbist_pass,
  input logic mbist_fail,
  input logic repair_write,
  input logic repair_apply
);

  // ==========================================================================
  // Arming
  // ==========================================================================
  // In simulation the synchronized reset and every flop start from random
  // values, and a spurious edge at time zero can push one random level out
  // of the reset synchronizer. The checks wait for three reset edges in a
  // row, after which the synchronizer carries only the real reset.
  logic [1:0] reset_held = '0;
  logic       armed = 1'b0;
  logic       checking;

  always_ff @(posedge clk) begin
    reset_held <= {reset_held[0], !rst_n};
    if (!rst_n && (&reset_held)) begin
      armed <= 1'b1;
    end
  end

  assign checking = rst_n && armed;

  // ==========================================================================
  // Helper state
  // ==========================================================================
  logic reset_ack_seen;
  logic core_taken;
  logic in_release;
  logic update_seen;
  logic records_hidden;
  logic overrun_seen;
  logic stop_kept;
  logic quiesce_acked;
  logic quiesce_released;

  logic command_write;
  logic program_write;
  logic record_read;
  logic write_taken;
  logic start_commit;
  logic stop_commit;
  logic entering;
  logic update_window;

  assign command_write = wr_req && addr == REG_COMMAND;
  assign program_write = wr_req && (addr == REG_MBIST_CTRL || (addr >= REG_MARCH0
                                                               && addr < REG_MARCH0 + 7'd4));
  assign record_read = rd_req && addr >= REG_MBIST_RESULT && addr <= REG_MBIST_FAILS1;
  assign write_taken = wr_req && !refused;
  assign start_commit = write_taken && addr == REG_COMMAND && wdata[CMD_BIST_START];

  // a taken ABORT, or a taken SCAN_CTRL write while enabled, which must disable
  assign stop_commit = write_taken && ((addr == REG_COMMAND && wdata[CMD_ABORT])
                                     || (addr == REG_SCAN_CTRL && scan_enable));

  // quiesce_req is up and the core has not been taken yet
  assign entering = quiesce_req && !hold && !core_taken;

  assign update_window = core_reset_req && hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_ack_seen   <= 1'b0;
      core_taken       <= 1'b0;
      in_release       <= 1'b1;
      update_seen      <= 1'b0;
      records_hidden   <= 1'b0;
      overrun_seen     <= 1'b0;
      stop_kept        <= 1'b0;
      quiesce_acked    <= 1'b0;
      quiesce_released <= 1'b0;
    end else begin
      if (!core_reset_req) begin
        reset_ack_seen <= 1'b0;
      end else if (reset_ack_sync) begin
        reset_ack_seen <= 1'b1;
      end

      if (!quiesce_req) begin
        core_taken <= 1'b0;
      end else if (hold) begin
        core_taken <= 1'b1;
      end

      if (!hold) begin
        in_release <= 1'b0;
      end

      if (repair_update && update_window) begin
        update_seen <= 1'b1;
      end

      if (start_commit) begin
        records_hidden <= 1'b1;
      end else if (mbist_start) begin
        records_hidden <= 1'b0;
      end

      if (clear) begin
        overrun_seen <= 1'b0;
      end else if (overrun_event) begin
        overrun_seen <= 1'b1;
      end

      if (!quiesce_req) begin
        stop_kept <= 1'b0;
      end else if (entering && stop_commit) begin
        stop_kept <= 1'b1;
      end

      if (!quiesce_req) begin
        quiesce_acked <= 1'b0;
      end else if (quiesce_ack_sync) begin
        quiesce_acked <= 1'b1;
      end

      if (quiesce_req) begin
        quiesce_released <= 1'b0;
      end else if (!quiesce_ack_sync) begin
        quiesce_released <= 1'b1;
      end
    end
  end

  // A reset also raises hold, can raise core_reset_req and drops the other
  // handshakes, so edge checks skip the first cycle after one.

  // ==========================================================================
  // Entry
  // ==========================================================================
  // a stop in the entry is kept until the acknowledge is seen
  entry_waits_for_ack :
  assert property (@(posedge clk) disable iff (!checking)
    entering && !quiesce_ack_sync |=> quiesce_req && !hold);

  entry_takes_core_at_ack :
  assert property (@(posedge clk) disable iff (!checking)
    entering && quiesce_ack_sync && !stop_commit && !stop_kept |=> quiesce_req && hold);

  entry_left_at_ack :
  assert property (@(posedge clk) disable iff (!checking)
    entering && quiesce_ack_sync && (stop_commit || stop_kept) |=> !quiesce_req && !hold
      && !core_reset_req);

  hold_taken_after_quiesce :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $rose(
      hold
  ) |-> $past(
      entering && quiesce_ack_sync && !stop_commit && !stop_kept
  ));

  // ==========================================================================
  // Four-phase quiesce handshake
  // ==========================================================================
  quiesce_req_held_until_ack :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $fell(
      quiesce_req
  ) |-> $past(
      quiesce_acked || quiesce_ack_sync
  ));

  quiesce_req_after_ack_low :
  assert property (@(posedge clk) disable iff (!checking) $rose(
      quiesce_req
  ) |-> $past(
      quiesce_released
  ));

  // scan_mode one edge after hold, SCAN_READY two edges after scan_mode
  scan_after_gate_closed :
  assert property (@(posedge clk) disable iff (!checking) $rose(
      scan_active
  ) |-> $past(
      $rose(hold)
  ));

  scan_ready_after_tails_load :
  assert property (@(posedge clk) disable iff (!checking) scan_ready |-> scan_active && $past(
      scan_active
  ) && $past(
      scan_active, 2
  ));

  scan_ready_rises :
  assert property (@(posedge clk) disable iff (!checking) $rose(
      scan_active
  ) |-> ##2 (scan_ready || !scan_enable || overrun_seen));

  // ==========================================================================
  // Exit and release
  // ==========================================================================
  // Checked in reset too, where a request that fell before the reset rises
  // again only after its old acknowledge.
  core_reset_raised_after_ack_low :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      core_reset_req
  ) |-> $past(
      !reset_ack_sync
  ));

  core_reset_raised_while_held :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $rose(
      core_reset_req
  ) |-> hold && (quiesce_req || in_release));

  hold_released_after_reset_ack :
  assert property (@(posedge clk) disable iff (!checking) $fell(
      hold
  ) |-> $past(
      core_reset_req && reset_ack_sync
  ) || $past(
      reset_ack_seen
  ));

  release_waits_for_update :
  assert property (@(posedge clk) disable iff (!checking) $fell(
      hold
  ) && $past(
      in_release
  ) && repair_wait |-> update_seen);

  // the core sees two clock edges with core_reset_req still high
  core_reset_three_edges_after_hold :
  assert property (@(posedge clk) disable iff (!checking) $fell(
      hold
  ) |-> core_reset_req ##1 core_reset_req ##1 core_reset_req ##1 !core_reset_req);

  core_reset_dropped_after_hold :
  assert property (@(posedge clk) disable iff (!checking) $fell(
      core_reset_req
  ) |-> $past(
      $fell(hold), 3
  ) && $past(
      reset_ack_seen
  ));

  quiesce_dropped_after_handshake :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $fell(
      quiesce_req
  ) |-> !hold && !core_reset_req && ($past(
      entering && quiesce_ack_sync && (stop_commit || stop_kept)
  ) || $past(
      !reset_ack_sync
  )));

  idle_after_quiesce_low :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $fell(
      quiesce_req
  ) && !quiesce_ack_sync |=> !busy);

  idle_only_after_quiesce_low :
  assert property (@(posedge clk) disable iff (!checking) $fell(
      busy
  ) |-> $past(
      !quiesce_ack_sync && !quiesce_req && !hold && !core_reset_req
  ));

  // ==========================================================================
  // Hold of the core clock and memories
  // ==========================================================================
  // the release holds the core without a request while an old acknowledge is high
  hold_only_quiesced_or_reset :
  assert property (@(posedge clk) disable iff (!checking)
    hold && !quiesce_req && !core_reset_req |-> in_release && $past(
      reset_ack_sync
  ));

  scan_only_held :
  assert property (@(posedge clk) disable iff (!checking) scan_active |-> hold && !core_reset_req);

  scan_mode_follows :
  assert property (@(posedge clk) disable iff (!checking) scan_mode == scan_active);

  scan_ready_only_active :
  assert property (@(posedge clk) disable iff (!checking) scan_ready |-> scan_active && scan_enable);

  scan_ready_falls_with_stop :
  assert property (@(posedge clk) disable iff (!checking) stop_commit |=> !scan_ready);

  scan_ready_falls_with_overrun :
  assert property (@(posedge clk) disable iff (!checking) overrun_event |=> !scan_ready);

  scan_and_bist_apart :
  assert property (@(posedge clk) disable iff (!checking) !(scan_active && mbist_active));

  idle_releases_core :
  assert property (@(posedge clk) disable iff (!checking)
    !busy |-> !hold && !core_reset_req && !quiesce_req && !scan_active);

  // ==========================================================================
  // Scan enable
  // ==========================================================================
  scan_enabled_follows :
  assert property (@(posedge clk) disable iff (!checking) scan_enabled == scan_enable);

  scan_enabled_set_by_write :
  assert property (@(posedge clk) disable iff (!checking)
    write_taken && addr == REG_SCAN_CTRL |=> scan_enabled == $past(
      wdata[SC_ENABLE]
  ));

  scan_enabled_cleared_by_stop :
  assert property (@(posedge clk) disable iff (!checking) stop_commit |=> !scan_enabled);

  scan_enabled_held :
  assert property (@(posedge clk) disable iff (!checking)
    !(write_taken && addr == REG_SCAN_CTRL) && !stop_commit |=> $stable(
      scan_enabled
  ));

  // ==========================================================================
  // Engine and repair strobes
  // ==========================================================================
  bist_active_at_commit :
  assert property (@(posedge clk) disable iff (!checking) start_commit |=> mbist_active);

  bist_active_only_committed :
  assert property (@(posedge clk) disable iff (!checking) $rose(
      mbist_active
  ) |-> $past(
      start_commit
  ));

  start_only_held :
  assert property (@(posedge clk) disable iff (!checking)
    mbist_start |-> hold && mbist_active && quiesce_req && !core_reset_req);

  abort_only_running :
  assert property (@(posedge clk) disable iff (!checking)
    mbist_abort |-> mbist_active && hold && !core_reset_req);

  apply_only_held :
  assert property (@(posedge clk) disable iff (!checking) repair_apply |-> hold);

  update_taken_in_window :
  assert property (@(posedge clk) disable iff (!checking)
    repair_update && update_window |-> repair_apply);

  update_stray_outside_window :
  assert property (@(posedge clk) disable iff (!checking)
    repair_update && !update_window |=> status_repair_stray);

  verdict_exclusive :
  assert property (@(posedge clk) disable iff (!checking) !(mbist_pass && mbist_fail));

  bist_ends_with_busy :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $fell(
      mbist_active
  ) |-> !busy && status_bist_done);

  // A run that never started the engine ends with no verdict, and its
  // records read zero from the BIST_START commit until the next start.
  abandoned_run_no_verdict :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $fell(
      mbist_active
  ) && records_hidden |-> !mbist_pass && !mbist_fail);

  records_hidden_until_start :
  assert property (@(posedge clk) disable iff (!checking) record_read && records_hidden |-> rdata == '0);

  for (genvar m = NUM_MEMS; m < MAX_MEMS; m++) begin : g_absent
    absent_result_zero :
    assert property (@(posedge clk) disable iff (!checking)
      rd_req && addr == REG_MBIST_RESULT |-> rdata[m*RESULT_WIDTH+:RESULT_WIDTH] == RESULT_NOT_RUN);

    absent_fail_count_zero :
    assert property (@(posedge clk) disable iff (!checking)
      rd_req && addr == REG_MBIST_FAILS0 + 7'(m >> 1)
      |-> rdata[(m&1)*MEM_FAIL_COUNT_WIDTH+:MEM_FAIL_COUNT_WIDTH] == '0);
  end

  // ==========================================================================
  // Refusal rules
  // ==========================================================================
  refused_write_changes_nothing :
  assert property (@(posedge clk) disable iff (!checking) wr_req && refused |=> $stable(
      {scan_enable, scan_fields, mbist_fields, march}
  ));

  refused_write_no_strobe :
  assert property (@(posedge clk) disable iff (!checking)
    wr_req && refused |-> !clear && !repair_write);

  refused_write_starts_nothing :
  assert property (@(posedge clk) disable iff (!checking) wr_req && refused |=> !$rose(
      mbist_active
  ));

  read_refused_only_unmapped :
  assert property (@(posedge clk) disable iff (!checking) rd_req |-> refused == !mapped);

  command_needs_one_bit :
  assert property (@(posedge clk) disable iff (!checking) command_write && !$onehot(
      wdata[CMD_APPLY:CMD_BIST_START]
  ) |-> refused);

  program_held_during_bist :
  assert property (@(posedge clk) disable iff (!checking) program_write && mbist_active |-> refused);

  enabled_scan_takes_only_disable :
  assert property (@(posedge clk) disable iff (!checking)
    wr_req && addr == REG_SCAN_CTRL && scan_enable && wdata[SC_ENABLE] |-> refused);

  start_refused_while_busy :
  assert property (@(posedge clk) disable iff (!checking)
    command_write && wdata[CMD_BIST_START] && busy |-> refused);

  // ==========================================================================
  // Sticky status
  // ==========================================================================
  overflow_event_wins :
  assert property (@(posedge clk) disable iff (!checking) overflow |=> status_overflow);

endmodule

bind mlb_sn_regs mlb_sn_regs_chk #(
  .NUM_MEMS(NUM_MEMS)
) u_mlb_sn_regs_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .quiesce_req        (quiesce_req),
  .quiesce_ack_sync   (quiesce_ack_sync),
  .core_reset_req     (core_reset_req),
  .reset_ack_sync     (reset_ack_sync),
  .hold               (hold),
  .scan_active        (scan_active),
  .scan_mode          (scan_mode),
  .busy               (busy),
  .repair_update      (repair_update),
  .repair_wait        (repair_wait),
  .rd_req             (ctl.rd_req),
  .wr_req             (ctl.wr_req),
  .addr               (ctl.addr),
  .wdata              (ctl.wdata),
  .mapped             (mapped),
  .refused            (ctl.refused),
  .rdata              (ctl.rdata),
  .overflow           (ctl.overflow),
  .scan_enable        (scan_enable),
  .scan_enabled       (cfg.scan_enabled),
  .scan_ready         (scan_ready),
  .scan_fields        ({slice_offset, packet_words, settle, scan_mode_bit}),
  .mbist_fields       ({repair_enable, background, MAX_MEMS'(select)}),
  .march              (mbist.march),
  .status_overflow    (overflow),
  .status_bist_done   (bist_done),
  .status_repair_stray(repair_stray),
  .overrun_event      (cfg.overrun_event),
  .clear              (cfg.clear),
  .mbist_start        (mbist.start),
  .mbist_abort        (mbist.abort),
  .mbist_active       (mbist_active),
  .mbist_pass         (mbist_pass),
  .mbist_fail         (mbist_fail),
  .repair_write       (repair.write),
  .repair_apply       (repair.apply)
);
