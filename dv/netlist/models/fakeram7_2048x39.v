// Simulation model of the platform's fakeram7_2048x39, on the pins of its liberty view

module fakeram7_2048x39 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [10:0] addr_in,
    input      [38:0] wd_in,
    output reg [38:0] rd_out
);
  reg [38:0] memory[0:2047];
  integer index;

  // The platform's own model ORs the write data into the old word, so we
  // keep ours. The output is only defined in the cycle after a read and goes
  // to X in any other cycle, a write included, to catch logic that relies on
  // a held value. An unknown enable or address spoils the whole array.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && ^{we_in, addr_in} !== 1'bx) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out <= {39{1'bx}};
      end else begin
        rd_out <= memory[addr_in];
      end
    end else begin
      rd_out <= {39{1'bx}};
      if (ce_in !== 1'b0)
        for (index = 0; index < 2048; index = index + 1) memory[index] <= {39{1'bx}};
    end
  end
endmodule
