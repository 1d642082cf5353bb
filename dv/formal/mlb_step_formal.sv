// ============================================================================
// mlb_step_formal.sv : one formal step delay
// ============================================================================

// Read with read_verilog -formal, because the slang frontend has no global
// clock. The width is fixed since the parameter cannot be set across the
// two frontends.
module mlb_step_formal (
  input  logic [31:0] value,
  output logic [31:0] value_past
);

  initial value_past = '0;

  always @($global_clock) begin
    value_past <= value;
  end

endmodule
