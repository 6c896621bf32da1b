// Simulation model of the platform's fakeregfile_128x64, on the pins of its liberty view

module fakeregfile_128x64 (
    input             rclk,
    input             ren_in,
    input      [6:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);
  reg [63:0] memory[0:127];
  integer index;

  // The output is only defined in the cycle after a read, so it goes to X
  // in any other cycle to catch logic that relies on a held value.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= memory[raddr_in];
    else rdata_out <= {64{1'bx}};
  end

  // An unknown write enable or address spoils the whole array
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx)
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    else if (wen_in !== 1'b0)
      for (index = 0; index < 128; index = index + 1) memory[index] <= {64{1'bx}};
  end
endmodule
