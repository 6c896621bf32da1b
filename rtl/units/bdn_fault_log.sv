// Fault log of the block. The units' records are taken round-robin, one per
// cycle, pass the once-per-tile filter and are queued for software, which
// pops them through FAULT_LOG. A record that finds the log full is dropped
// and counted, unless a pop in the same cycle frees a place for it.

module bdn_fault_log
  import bdn_pkg::*;
#(
    parameter int unsigned SOURCES = 6,
    parameter int unsigned DEPTH   = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        log_clear,
    input  logic          [SOURCES-1:0] source_valid,
    input  fault_record_t [SOURCES-1:0] source_fault,
    output logic          [SOURCES-1:0] source_ready,
    input  logic                        log_pop,
    output logic                        log_valid,
    output fault_record_t               log_head,
    output logic                        log_passed,
    output fault_cause_e                log_passed_cause,
    output logic                        log_pushed,
    output logic                        log_dropped
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 2);

  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  logic capture_valid_q;
  fault_record_t capture_q;
  fault_record_t granted;
  logic filter_sweeping;
  logic pass_valid;
  fault_record_t pass_record;
  logic push_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  // The spare entry keeps the FIFO from ever reporting full
  logic push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] count;

  // Records wait while the filter is swept
  assign request = filter_sweeping ? '0 : source_valid;

  bdn_arbiter #(
      .N(SOURCES)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(1'b1),
      .grant  (grant)
  );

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

  bdn_fault_filter u_filter (
      .clk            (clk),
      .rst_n          (rst_n),
      .filter_clear   (log_clear),
      .record_valid   (capture_valid_q),
      .record         (capture_q),
      .filter_sweeping(filter_sweeping),
      .pass_valid     (pass_valid),
      .pass_record    (pass_record)
  );

  // The FIFO has one entry more than the log, so a record that meets a full
  // log in the cycle of a pop is stored before the popped entry has left
  assign push_taken = pass_valid && (count < COUNT_W'(DEPTH) || log_pop);

  bdn_fifo #(
      .WIDTH($bits(fault_record_t)),
      .DEPTH(DEPTH + 1)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_taken),
      .push_data (pass_record),
      .push_ready(push_ready),
      .pop_valid (log_valid),
      .pop_data  (log_head),
      .pop_ready (log_pop),
      .count     (count)
  );

  assign log_passed = pass_valid;
  assign log_passed_cause = pass_record.cause;
  assign log_pushed = push_taken;
  assign log_dropped = pass_valid && !push_taken;

endmodule
