// Reset line of the block and of every testbench model

interface bdn_tb_reset_if (
    input logic clk
);

  logic rst_n;

endinterface
