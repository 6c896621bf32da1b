// One SECDED-protected ring bank, decoded on the way out

module bdn_ring_bank
  import bdn_pkg::*;
(
    input  logic                   clk,
    input  logic                   enable,
    input  logic                   write,
    input  logic [BANK_ADDR_W-1:0] addr,
    input  logic [     CODE_W-1:0] write_code,
    output logic [     WORD_W-1:0] read_data,
    output logic                   read_single,
    output logic                   read_double
);

  logic [CODE_W-1:0] read_code;
  secded_result_t decoded;

  bdn_ram_sp #(
      .WIDTH(CODE_W),
      .DEPTH(BANK_DEPTH)
  ) u_ram (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .addr      (addr),
      .write_data(write_code),
      .read_data (read_code)
  );

  assign decoded     = secded_decode(read_code);
  assign read_data   = decoded.data;
  assign read_single = decoded.corrected;
  assign read_double = decoded.uncorrectable;

endmodule
