// Assertions on job control, bound into every bdn_job_ctrl

// Assertions sample rst_n through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */

module bdn_job_ctrl_check
  import bdn_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          psel,
    input logic                          penable,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          irq,
    input job_desc_t                     job_desc,
    input logic                          job_active,
    input logic                          job_start,
    input logic                          job_apt_accept,
    input logic                          job_apt_hold,
    input logic                          job_apt_parity,
    input logic                          complete,
    input logic                          job_drain,
    input logic                          job_abort,
    input logic                          job_abort_issue,
    input logic                          armed,
    input logic                          aborting,
    input logic                          ctrl_arm,
    input logic                          ctrl_abort,
    input logic                          units_idle,
    input logic                          abort_done,
    input logic      [3+DECOMPRESSORS:0] fault_valid,
    input logic      [3+DECOMPRESSORS:0] fault_ready,
    input logic      [              3:0] irq_status,
    input logic      [              3:0] irq_mask,
    input logic                          bitmap_sweeping,
    input logic      [             15:0] bitmap_count,
    input logic      [             17:0] bitmap_total,
    input logic                          bitmap_full,
    input logic                          filter_sweeping,
    input logic                          log_pop,
    input logic                          log_passed,
    input logic                          log_pushed,
    input logic                          log_dropped
);

  // A reset that is already low at time zero gives the simulator no edge to
  // act on, so the reset checks start from the second edge in reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  // APB
  a_pready_reset :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !pready);
  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready);
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  // Interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_mask));

  // Job state
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !job_start);
  a_start_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> job_active && !armed);

  // An arm that finds no job, or the running one completing, starts at once,
  // so STATUS reads active from the next cycle
  a_arm_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctrl_arm && !job_abort_issue && (!job_active || complete) |=> job_start);
  a_start_armed :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> $past(armed || ctrl_arm));
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && !job_start |-> $stable(
      job_desc
  ));
  a_accept_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_apt_accept |-> job_active && !aborting);
  a_hold_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_apt_hold |-> job_active && !aborting);
  a_parity_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && !job_start |-> $stable(
      job_apt_parity
  ));
  a_drain_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_drain |-> job_active);
  a_sweep_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_active && !aborting && bitmap_sweeping |-> job_apt_hold && !job_apt_accept);

  // Next frame held once this one is written
  a_full_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_active && !aborting && bitmap_full |-> job_apt_hold);

  // No burst taken in the completing cycle or the one before
  a_closed_at_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
                   complete |-> !job_apt_accept && job_apt_hold && $past(
      !job_apt_accept && job_apt_hold
  ));

  // Abort seen by the units from the flop, by the request hand-over from the
  // CTRL write on
  a_abort_units :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort == aborting);
  a_abort_issue :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort_issue == (aborting || ctrl_abort));

  // The units never see a start and the abort in one cycle
  a_start_abort_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_start && job_abort));

  // The abort ends on two idle samples, both taken at least a cycle after the
  // units saw it. They are taken by a flop, as job control takes its own, so
  // that an idle flag driven at the clock edge is seen the same way by both.
  logic aborting_q;
  logic [1:0] abort_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q   <= 1'b0;
      abort_idle_q <= '0;
    end else begin
      aborting_q   <= aborting;
      abort_idle_q <= {abort_idle_q[0], aborting && aborting_q && units_idle};
    end
  end

  a_abort_done_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_done |-> aborting && abort_idle_q == 2'b11);
  // Abort drops the armed job, and an arm during the abort is dropped
  a_abort_drops_armed :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_abort |=> !armed);
  a_abort_no_arm :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |-> !armed);
  a_abort_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_done |=> !job_active && !armed && !aborting);

  // Bitmap never counts past the frame
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_active && !bitmap_sweeping && !job_start |-> 18'(bitmap_count) <= bitmap_total ||
      bitmap_full);

  // Fault log takes one record per cycle
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fault_ready));
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fault_ready & ~fault_valid) == '0);

  // Filter cleared with the bitmap, records held meanwhile
  a_filter_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) bitmap_sweeping |-> filter_sweeping);
  a_sweep_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) filter_sweeping |-> fault_ready == '0);

  // Only passed records reach the log or its overflow count
  a_log_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   log_passed == (log_pushed || log_dropped) && !(log_pushed && log_dropped));

  // A pop makes room in the same cycle
  a_pop_makes_room :
  assert property (@(posedge clk) disable iff (!rst_n) log_passed && log_pop |-> log_pushed);

endmodule

bind bdn_job_ctrl bdn_job_ctrl_check u_job_ctrl_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .job_desc       (job_desc),
    .job_active     (job_active),
    .job_start      (job_start),
    .job_apt_accept (job_apt_accept),
    .job_apt_hold   (job_apt_hold),
    .job_apt_parity (job_apt_parity),
    .complete       (complete),
    .job_drain      (job_drain),
    .job_abort      (job_abort),
    .job_abort_issue(job_abort_issue),
    .armed          (armed_q),
    .aborting       (aborting_q),
    .ctrl_arm       (ctrl_arm),
    .ctrl_abort     (ctrl_abort),
    .units_idle     (units_idle),
    .abort_done     (abort_done),
    .fault_valid    (fault_valid),
    .fault_ready    (fault_ready),
    .irq_status     (u_regs.irq_status_q),
    .irq_mask       (u_regs.irq_mask_q),
    .bitmap_sweeping(bitmap_sweeping),
    .bitmap_count   (u_bitmap.count_q),
    .bitmap_total   (u_bitmap.total_q),
    .bitmap_full    (bitmap_full),
    .filter_sweeping(u_fault_log.filter_sweeping),
    .log_pop        (log_pop),
    .log_passed     (log_passed),
    .log_pushed     (log_pushed),
    .log_dropped    (log_dropped)
);
