// Cover points of one write tracker of the write engine

module bdn_tb_cover_write (
    input logic clk,
    input logic rst_n,
    input logic job_abort,
    input logic retry_pending,
    input logic retry_done,
    input logic retry_failed,
    input logic reads_all_busy
);

  // First cycle of an abort
  logic abort_q = 1'b0;

  always_ff @(posedge clk) abort_q <= job_abort;

  c_retry_recovered :
  cover property (@(posedge clk) disable iff (!rst_n) retry_done);
  c_retry_failed :
  cover property (@(posedge clk) disable iff (!rst_n) retry_failed);
  c_abort_reads_retry :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && !abort_q && retry_pending && reads_all_busy);

endmodule
