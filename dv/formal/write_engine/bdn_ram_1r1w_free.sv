// Stand-in for the one-read one-write RAM in the write path proof. The read
// data is left free, which covers any contents, so the record buffer's 24
// Kbit drop out of the proof. The header lines do not pass through a RAM.

module bdn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign read_data = free_data;

endmodule
