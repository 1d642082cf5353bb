// ============================================================================
// fakeram7_256x32.v : ASAP7 fakeram model for netlist runs
// ============================================================================

module fakeram7_256x32 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [ 7:0] addr_in,
  input  wire [31:0] wd_in,
  output reg  [31:0] rd_out
);

  reg     [31:0] memory[0:255];
  integer        word;

  // A write or an idle cycle leaves rd_out unchanged. An unknown enable or
  // address spoils the words that the access may have written, so that an
  // X from the netlist is never read back as a clean value.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= memory[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= 32'bx;
    end

    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx) begin
        for (word = 0; word < 256; word = word + 1) begin
          memory[word] <= 32'bx;
        end
      end else if (ce_in === 1'b1 && we_in === 1'b1) begin
        memory[addr_in] <= wd_in;
      end else begin
        memory[addr_in] <= 32'bx;
      end
    end
  end

endmodule
