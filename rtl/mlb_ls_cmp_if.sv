// ============================================================================
// mlb_ls_cmp_if.sv : sequencer to compare unit
// ============================================================================

interface mlb_ls_cmp_if
  import mlb_ls_pkg::*;
#(
  parameter int unsigned COMPARE_GROUPS = 8
);

  // Sequencer side. compare_on gates the group register's load in this
  // cycle. isolate selects the hold register onto soc_out. safe_load loads
  // SAFE_OUT into the hold register at the end of this cycle. The strobes
  // selftest_start and inject are high in the access cycle of an accepted
  // command that takes effect, and the first flip follows in the next
  // cycle. abort is high in a rollback-entry cycle and drops a self-test.
  logic                      compare_on;
  logic                      isolate;
  logic                      safe_load;
  logic                      selftest_start;
  logic                      inject;
  logic [   GROUP_WIDTH-1:0] inject_group;
  logic                      abort;

  // Compare side. groups is the group register. mismatch is high when a
  // group bit other than a self-test flip's is set. selftest_done is high
  // in the cycle at whose end selftest_result loads, with selftest_fail
  // when a group did not fire.
  logic                      mismatch;
  logic [COMPARE_GROUPS-1:0] groups;
  logic                      selftest_busy;
  logic                      selftest_done;
  logic                      selftest_fail;
  logic [COMPARE_GROUPS-1:0] selftest_result;

  modport seq(
      output compare_on,
      output isolate,
      output safe_load,
      output selftest_start,
      output inject,
      output inject_group,
      output abort,
      input mismatch,
      input selftest_busy
  );

  modport cmp(
      input compare_on,
      input isolate,
      input safe_load,
      input selftest_start,
      input inject,
      input inject_group,
      input abort,
      output mismatch,
      output groups,
      output selftest_busy,
      output selftest_done,
      output selftest_fail,
      output selftest_result
  );

  modport regs(
      input groups,
      input selftest_busy,
      input selftest_done,
      input selftest_fail,
      input selftest_result
  );

endinterface
