// ============================================================================
// mlb_dp_if.sv : PRPG and compactor controls
// ============================================================================

interface mlb_dp_if #(
  parameter int unsigned NUM_CHAINS = 32
);

  import mlb_pkg::*;

  // --------------------------------------------------------------------------
  // Strobes, from mlb_seq
  // --------------------------------------------------------------------------
  logic                    prpg_load;
  logic                    prpg_step;
  logic                    edt_mode;
  logic                    misr_clear;
  logic                    misr_sample;
  logic                    mask_load;

  // --------------------------------------------------------------------------
  // Register values, from mlb_regs
  // --------------------------------------------------------------------------
  logic [  LFSR_WIDTH-1:0] seed;
  logic [WEIGHT_WIDTH-1:0] weight;
  logic [  NUM_CHAINS-1:0] mask_next;

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  logic                    seed_zero;
  logic [  MISR_WIDTH-1:0] misr;
  logic [  MISR_WIDTH-1:0] lines;

  modport seq(
      output prpg_load,
      output prpg_step,
      output edt_mode,
      output misr_clear,
      output misr_sample,
      output mask_load,
      input seed_zero,
      input misr
  );

  modport regs(output seed, output weight, output mask_next, input misr);

  modport prpg(
      input prpg_load,
      input prpg_step,
      input edt_mode,
      input seed,
      input weight,
      output seed_zero
  );

  modport cmp(
      input misr_clear,
      input misr_sample,
      input mask_load,
      input mask_next,
      output misr,
      output lines
  );

  modport edt(input edt_mode, input lines);

endinterface
