// Simulation model of the platform's fakeram_256x64, on the pins of its liberty view

module fakeram_256x64 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 7:0] addr_in,
    input      [63:0] wd_in,
    output reg [63:0] rd_out
);
  reg [63:0] memory[0:255];
  integer index;

  // The platform's own model ORs the write data into the old word, so we
  // keep ours. The output is only defined in the cycle after a read and goes
  // to X in any other cycle, a write included, to catch logic that relies on
  // a held value. An unknown enable or address spoils the whole array.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && ^{we_in, addr_in} !== 1'bx) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out <= {64{1'bx}};
      end else begin
        rd_out <= memory[addr_in];
      end
    end else begin
      rd_out <= {64{1'bx}};
      if (ce_in !== 1'b0)
        for (index = 0; index < 256; index = index + 1) memory[index] <= {64{1'bx}};
    end
  end
endmodule
