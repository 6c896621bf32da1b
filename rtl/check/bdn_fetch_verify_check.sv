// Bound assertions of the verify read unit

module bdn_fetch_verify_check
  import bdn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_abort,

    input logic            [DECOMPRESSORS-1:0] dcp_fch_verify_valid,
    input verify_request_t [DECOMPRESSORS-1:0] dcp_fch_verify,
    input logic            [DECOMPRESSORS-1:0] fch_dcp_verify_ready,

    input logic verify_tracker_valid,
    input logic tracker_verify_ready,
    input logic verify_event_fire,
    input logic verify_event_last,

    input logic          verify_fault_valid,
    input fault_record_t verify_fault,
    input logic          verify_fault_ready,
    input logic          verify_mark_valid,
    input tile_pos_t     verify_mark_pos,
    input fault_cause_e  verify_mark_cause,
    input logic          verify_mark_ready,
    input logic          verify_idle
);

  // A reset that is already low at time zero gives the simulator no edge to
  // act on, so the reset checks start from the second edge in reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset, flops do not
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Requests accepted and not yet ended in a record
  logic [2:0] accepted;
  logic [3:0] open_q;
  logic record_fire;
  logic read_open_q;

  always_comb begin
    accepted = '0;
    for (int d = 0; d < DECOMPRESSORS; d++) begin
      accepted = accepted + 3'(dcp_fch_verify_valid[d] && fch_dcp_verify_ready[d]);
    end
  end

  assign record_fire = verify_fault_valid && verify_fault_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 4'(accepted) - 4'(record_fire);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= 1'b0;
    end else if (verify_tracker_valid && tracker_verify_ready) begin
      read_open_q <= 1'b1;
    end else if (verify_event_fire && verify_event_last) begin
      read_open_q <= 1'b0;
    end
  end

  // Every accepted request ends in exactly one record, and only those do
  record_owed :
  assert property (record_fire |-> open_q != '0);
  idle_nothing_owed :
  assert property (verify_idle |-> open_q == '0 && !read_open_q && !verify_mark_valid);
  one_accept :
  assert property (accepted <= 3'd1);

  // Records carry the length or the header cause
  record_cause :
  assert property (verify_fault_valid |-> !verify_fault.recovered
      && (verify_fault.cause == CAUSE_LENGTH || verify_fault.cause == CAUSE_HEADER));
  mark_cause :
  assert property (verify_mark_valid |->
      verify_mark_cause == CAUSE_LENGTH || verify_mark_cause == CAUSE_HEADER);

  // Handshakes hold
  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_request
    request_hold :
    assert property (dcp_fch_verify_valid[d] && !fch_dcp_verify_ready[d] |=>
        dcp_fch_verify_valid[d] && $stable(
        dcp_fch_verify[d]
    ));
  end
  fault_hold :
  assert property (verify_fault_valid && !verify_fault_ready |=> verify_fault_valid && $stable(
      verify_fault
  ));
  mark_hold :
  assert property (verify_mark_valid && !verify_mark_ready |=> verify_mark_valid && $stable(
      verify_mark_pos
  ) && $stable(
      verify_mark_cause
  ));

  // One verify read at a time, none issued in an abort
  read_single :
  assert property (verify_tracker_valid |-> !read_open_q);
  beats_inside_read :
  assert property (verify_event_fire |-> read_open_q);
  no_issue_in_abort :
  assert property (verify_tracker_valid |-> !job_abort);

  // Quiet in reset
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n && reset_held_q |-> !verify_tracker_valid
      && !verify_fault_valid && !verify_mark_valid && (fch_dcp_verify_ready == '0));

endmodule

bind bdn_fetch_verify bdn_fetch_verify_check u_fetch_verify_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .job_abort           (job_abort),
    .dcp_fch_verify_valid(dcp_fch_verify_valid),
    .dcp_fch_verify      (dcp_fch_verify),
    .fch_dcp_verify_ready(fch_dcp_verify_ready),
    .verify_tracker_valid(verify_tracker_valid),
    .tracker_verify_ready(tracker_verify_ready),
    .verify_event_fire   (tracker_event_fire && tracker_event.kind == bdn_fetch_pkg::READ_VERIFY),
    .verify_event_last   (tracker_event.last),
    .verify_fault_valid  (verify_fault_valid),
    .verify_fault        (verify_fault),
    .verify_fault_ready  (verify_fault_ready),
    .verify_mark_valid   (verify_mark_valid),
    .verify_mark_pos     (verify_mark_pos),
    .verify_mark_cause   (verify_mark_cause),
    .verify_mark_ready   (verify_mark_ready),
    .verify_idle         (verify_idle)
);
