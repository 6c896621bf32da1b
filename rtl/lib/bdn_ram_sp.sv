// Single-port RAM wrapper with one cycle of read latency. Synthesis builds
// that define BDN_FAKERAM get the platform macro of the same shape, every
// other build gets the behavioral array below.

module bdn_ram_sp #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) memory_q[addr] <= write_data;
      else read_data <= memory_q[addr];
    end
  end

endmodule
