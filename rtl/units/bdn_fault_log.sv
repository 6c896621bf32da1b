// Fault log FIFO fed round-robin from the units, one record per cycle

module bdn_fault_log
  import bdn_pkg::*;
#(
    parameter int unsigned SOURCES = 6,
    parameter int unsigned DEPTH   = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic          [SOURCES-1:0] source_valid,
    input  fault_record_t [SOURCES-1:0] source_fault,
    output logic          [SOURCES-1:0] source_ready,
    input  logic                        log_pop,
    output logic                        log_valid,
    output fault_record_t               log_head,
    output logic                        log_pushed,
    output logic                        log_dropped
);

  logic [SOURCES-1:0] grant;
  logic capture_valid_q;
  fault_record_t capture_q;
  fault_record_t granted;
  logic push_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fullness is taken from push_ready
  logic [$clog2(DEPTH+1)-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  bdn_arbiter #(
      .N(SOURCES)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(source_valid),
      .advance(1'b1),
      .grant  (grant)
  );

  // Every offered record is taken, a full log drops it and counts it
  assign source_ready = grant;

  always_comb begin
    granted = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (grant[i]) granted = source_fault[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= |grant;
    end
  end

  always_ff @(posedge clk) begin
    if (|grant) capture_q <= granted;
  end

  bdn_fifo #(
      .WIDTH($bits(fault_record_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(capture_valid_q),
      .push_data (capture_q),
      .push_ready(push_ready),
      .pop_valid (log_valid),
      .pop_data  (log_head),
      .pop_ready (log_pop),
      .count     (count)
  );

  assign log_pushed  = capture_valid_q && push_ready;
  assign log_dropped = capture_valid_q && !push_ready;

endmodule
