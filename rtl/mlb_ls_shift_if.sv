// ============================================================================
// mlb_ls_shift_if.sv : checkpoint and restore shifting
// ============================================================================

interface mlb_ls_shift_if;

  // Sequencer side. start is high in the cycle before scan enable rises,
  // restore holds from start to done and selects a restore over a
  // checkpoint. commit is high in the decision cycle of a checkpoint whose
  // streams were equal, and the written bank becomes current at its end.
  logic start;
  logic restore;
  logic commit;

  // Clock control side. scan_en is the common scan enable. capture is high
  // in the first cycle of each four-cycle frame, at whose end the scan-out
  // is sampled, and pulse in its last cycle, whose ending edge shifts both
  // cores. last marks the final frame with capture and pulse. done is high
  // in the decision cycle, POST cycles after scan enable falls.
  logic scan_en;
  logic capture;
  logic pulse;
  logic last;
  logic done;

  // Scan side, valid in the decision cycle. state_diff is high when the
  // two cores' streams differed, crc_ok when the CRC over the words read
  // equals the stored CRC.
  logic state_diff;
  logic crc_ok;

  // Store side
  logic bank_valid;
  logic bank_current;

  modport seq(
      output start,
      output restore,
      output commit,
      input scan_en,
      input done,
      input state_diff,
      input crc_ok,
      input bank_valid
  );

  modport occ(input start, output scan_en, output capture, output pulse, output last, output done);

  modport scan(
      input start,
      input restore,
      input capture,
      input pulse,
      input last,
      input done,
      output state_diff,
      output crc_ok
  );

  modport store(input start, input restore, input commit, output bank_valid, output bank_current);

  modport regs(input bank_valid, input bank_current);

endinterface
