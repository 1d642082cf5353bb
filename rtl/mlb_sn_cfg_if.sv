// ============================================================================
// mlb_sn_cfg_if.sv : register file to scan host and clock control
// ============================================================================

interface mlb_sn_cfg_if #(
  parameter int unsigned CHANNEL_WIDTH = 8
);

  import mlb_sn_pkg::*;

  // --------------------------------------------------------------------------
  // Hold state and scan settings, from mlb_sn_regs
  // --------------------------------------------------------------------------
  // hold: the core clock is stopped but for scan pulses and the collars
  // drive the memories. scan_active: the scan host takes slices and scan
  // enable is high between captures. scan_enabled: SCAN_CTRL.ENABLE, from
  // the enabling commit to the disabling one. clear is a pulse with the
  // enabling write.
  logic                             hold;
  logic                             scan_active;
  logic                             scan_enabled;
  logic                             clear;
  logic                             mode;
  logic [         SETTLE_WIDTH-1:0] settle;
  logic [   SLICE_OFFSET_WIDTH-1:0] slice_offset;

  // --------------------------------------------------------------------------
  // Scan status, from mlb_sn_scan
  // --------------------------------------------------------------------------
  // busy covers a pulse sequence from the shift request to the reload.
  logic                             busy;
  logic                             fail_event;
  logic                             overrun_event;
  logic [    SCAN_PACKET_WIDTH-1:0] packets;
  logic [SCAN_FAIL_COUNT_WIDTH-1:0] fail_count;
  logic [    SCAN_PACKET_WIDTH-1:0] first_fail;
  logic [        CHANNEL_WIDTH-1:0] fail_channels;

  modport regs(
      output hold,
      output scan_active,
      output scan_enabled,
      output clear,
      output mode,
      output settle,
      output slice_offset,
      input busy,
      input fail_event,
      input overrun_event,
      input packets,
      input fail_count,
      input first_fail,
      input fail_channels
  );

  modport scan(
      input hold,
      input scan_active,
      input scan_enabled,
      input clear,
      input mode,
      input settle,
      input slice_offset,
      output busy,
      output fail_event,
      output overrun_event,
      output packets,
      output fail_count,
      output first_fail,
      output fail_channels
  );

  modport occ(input hold, input scan_active, input settle);

  modport collar(input hold);

endinterface
