// Cover point of the codec reads timed against their tile's fill end

module bdn_tb_cover_fill_end (
    input logic clk,
    input logic rst_n
);

  // The count is kept by the testbench class that times the reads
  int counted_q = 0;

  always_ff @(posedge clk) counted_q <= bdn_tb_pkg::fill_end_window_reads;

  c_fill_end_read :
  cover property (@(posedge clk) disable iff (!rst_n) bdn_tb_pkg::fill_end_window_reads != counted_q);

endmodule

bind bdn_fbc bdn_tb_cover_fill_end u_tb_cover_fill_end (
    .clk  (clk),
    .rst_n(rst_n)
);
