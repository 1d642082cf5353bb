/* ============================================================================
   mlb_faultcov_cells.lib : kyupy primitive gates for coverage mapping
   ============================================================================ */

library (mlb_faultcov_cells) {
  delay_model : table_lookup;
  time_unit : "1ns";
  capacitive_load_unit (1, pf);

  /* inverters and buffers */
  cell (INV1) {
    area : 1;
    pin (i0) { direction : input; }
    pin (o)  { direction : output; function : "!i0"; }
  }
  cell (BUF1) {
    area : 2;
    pin (i0) { direction : input; }
    pin (o)  { direction : output; function : "i0"; }
  }

  /* simple gates */
  cell (NAND2) {
    area : 2;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (o)  { direction : output; function : "!(i0 & i1)"; }
  }
  cell (NOR2) {
    area : 2;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (o)  { direction : output; function : "!(i0 | i1)"; }
  }
  cell (AND2) {
    area : 3;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (o)  { direction : output; function : "i0 & i1"; }
  }
  cell (OR2) {
    area : 3;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (o)  { direction : output; function : "i0 | i1"; }
  }
  cell (NAND3) {
    area : 3;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (i2) { direction : input; }
    pin (o)  { direction : output; function : "!(i0 & i1 & i2)"; }
  }
  cell (NOR3) {
    area : 3;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (i2) { direction : input; }
    pin (o)  { direction : output; function : "!(i0 | i1 | i2)"; }
  }
  cell (XOR2) {
    area : 5;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (o)  { direction : output; function : "i0 ^ i1"; }
  }
  cell (XNOR2) {
    area : 5;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (o)  { direction : output; function : "!(i0 ^ i1)"; }
  }

  /* complex gates */
  cell (AOI21) {
    area : 3;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (i2) { direction : input; }
    pin (o)  { direction : output; function : "!((i0 & i1) | i2)"; }
  }
  cell (OAI21) {
    area : 3;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (i2) { direction : input; }
    pin (o)  { direction : output; function : "!((i0 | i1) & i2)"; }
  }
  cell (AOI22) {
    area : 4;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (i2) { direction : input; }
    pin (i3) { direction : input; }
    pin (o)  { direction : output; function : "!((i0 & i1) | (i2 & i3))"; }
  }
  cell (OAI22) {
    area : 4;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (i2) { direction : input; }
    pin (i3) { direction : input; }
    pin (o)  { direction : output; function : "!((i0 | i1) & (i2 | i3))"; }
  }
  cell (MUX21) {
    area : 5;
    pin (i0) { direction : input; }
    pin (i1) { direction : input; }
    pin (i2) { direction : input; }
    pin (o)  { direction : output; function : "(i0 & !i2) | (i1 & i2)"; }
  }

  /* flop */
  cell (DFF) {
    area : 8;
    ff (IQ, IQN) {
      clocked_on : "CLK";
      next_state : "D";
    }
    pin (CLK) { direction : input; clock : true; }
    pin (D)   { direction : input; }
    pin (Q)   { direction : output; function : "IQ"; }
  }
}
