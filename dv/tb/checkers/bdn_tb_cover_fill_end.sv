// Cover point of the codec reads timed against their tile's fill end

module bdn_tb_cover_fill_end (
    input logic clk,
    input logic rst_n
);

  // Raised by the testbench class that times the reads
  c_fill_end_read :
  cover property (@(posedge clk) disable iff (!rst_n) bdn_tb_pkg::fill_end_window_read);

endmodule

bind bdn_fbc bdn_tb_cover_fill_end u_tb_cover_fill_end (
    .clk  (clk),
    .rst_n(rst_n)
);
