// ============================================================================
// mlb_edt_chk.sv : production-scan session checks
// ============================================================================

module mlb_edt_chk
  import mlb_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    active,
  input logic                    shift_tick,
  input logic                    aligned,
  input logic [EDT_CHANNELS-1:0] inject,
  input logic                    edt_mode,
  input logic [  MISR_WIDTH-1:0] lines,
  input logic [   PAR_WIDTH-1:0] wpi,
  input logic [   PAR_WIDTH-1:0] wpo
);

  localparam int unsigned MARKER_BIT = EDT_CHANNELS;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  logic                    marker;
  logic                    ticking;
  logic [EDT_CHANNELS-1:0] folded;
  logic [EDT_CHANNELS-1:0] folded_q;
  logic [EDT_CHANNELS-1:0] folded_qq;

  assign marker  = active && wpi[MARKER_BIT];
  assign ticking = active && shift_tick;

  always_comb begin
    folded = '0;
    for (int j = 0; j < MISR_WIDTH; j++) begin
      folded[j%EDT_CHANNELS] ^= lines[j];
    end
  end

  always_ff @(posedge clk) begin
    folded_q  <= folded;
    folded_qq <= folded_q;
  end

  // ==========================================================================
  // Session contract with the sequencer
  // ==========================================================================
  mlb_edt_active_in_mode :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> edt_mode);

  mlb_edt_shift_only_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ticking |-> aligned);

  // ==========================================================================
  // Marker
  // ==========================================================================
  mlb_edt_aligned_from_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(aligned) |-> $past(marker));

  mlb_edt_aligned_holds :
  assert property (@(posedge clk) disable iff (!rst_n) aligned && active |=> aligned);

  mlb_edt_aligned_clears :
  assert property (@(posedge clk) disable iff (!rst_n) !active |=> !aligned);

  mlb_edt_marker_seen :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(aligned));

  // ==========================================================================
  // Channels
  // ==========================================================================
  // The sequencer still ticks in the first cycle of the synchronized reset,
  // while inject is already gated off. The PRPG resets at that edge.
  mlb_edt_channel_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n) ticking |-> inject == wpi[EDT_CHANNELS-1:0]);

  mlb_edt_channel_idle :
  assert property (@(posedge clk) !ticking |-> inject == '0);

  // ==========================================================================
  // Parallel outputs
  // ==========================================================================
  mlb_edt_fold_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    active ##1 active |=> !active || wpo[EDT_CHANNELS-1:0] == folded_qq);

  mlb_edt_wpo_idle :
  assert property (@(posedge clk) !active |-> wpo == '0);

  mlb_edt_wpo_unused_zero :
  assert property (@(posedge clk) wpo[PAR_WIDTH-1:MARKER_BIT+1] == '0);

  mlb_edt_ready :
  assert property (@(posedge clk) wpo[MARKER_BIT] == (active && !aligned));

endmodule

bind mlb_edt mlb_edt_chk u_mlb_edt_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .active    (edt.active),
  .shift_tick(edt.shift_tick),
  .aligned   (edt.aligned),
  .inject    (edt.inject),
  .edt_mode  (dp.edt_mode),
  .lines     (dp.lines),
  .wpi       (wpi),
  .wpo       (wpo)
);
