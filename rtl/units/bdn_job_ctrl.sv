// Job control and error log. An armed shadow descriptor becomes the active
// job when no job runs, in the cycle of the arm write itself, or in the cycle
// the running job completes, which is when its written-tile bitmap is full and
// every unit has been idle for two cycles. Each job carries a frame parity
// that the aperture compares with address bit 25, so accesses of the next
// frame wait and late repeats of a finished frame are refused. Abort stops the
// hand-over of new DRAM requests from the cycle of the CTRL write, reaches the
// units one cycle later and ends once every unit has been idle for two cycles
// after that. Abort drops the armed descriptor, and an arm written during the
// abort is dropped too. Faults from all units are merged into one log that
// software pops through FAULT_LOG, after a filter that keeps the first
// reference fault of each tile in the job.

module bdn_job_ctrl
  import bdn_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic          [   APB_ADDR_W-1:0] paddr,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic          [   APB_DATA_W-1:0] pwdata,
    input  logic          [ APB_DATA_W/8-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection is not checked
    input  logic          [              2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              pready,
    output logic          [   APB_DATA_W-1:0] prdata,
    output logic                              pslverr,
    output logic                              irq,
    output job_desc_t                         job_desc,
    output logic                              job_active,
    output logic                              job_start,
    output logic                              job_apt_accept,
    output logic                              job_apt_hold,
    output logic                              job_apt_parity,
    output logic                              job_drain,
    output logic                              job_abort,
    output logic                              job_abort_issue,
    input  logic                              apt_job_tile_valid,
    input  tile_pos_t                         apt_job_tile_pos,
    input  logic                              apt_job_idle,
    input  logic                              cmp_job_idle,
    input  logic                              wre_job_idle,
    input  logic                              hdr_job_idle,
    input  logic                              fch_job_idle,
    input  logic          [DECOMPRESSORS-1:0] dcp_job_idle,
    input  logic                              apt_job_fault_valid,
    input  fault_record_t                     apt_job_fault,
    output logic                              job_apt_fault_ready,
    input  logic                              wre_job_fault_valid,
    input  fault_record_t                     wre_job_fault,
    output logic                              job_wre_fault_ready,
    input  logic                              hdr_job_fault_valid,
    input  fault_record_t                     hdr_job_fault,
    output logic                              job_hdr_fault_ready,
    input  logic                              fch_job_fault_valid,
    input  fault_record_t                     fch_job_fault,
    output logic                              job_fch_fault_ready,
    input  logic          [DECOMPRESSORS-1:0] dcp_job_fault_valid,
    input  fault_record_t [DECOMPRESSORS-1:0] dcp_job_fault,
    output logic          [DECOMPRESSORS-1:0] job_dcp_fault_ready,
    input  logic                              apt_job_illegal_read,
    input  logic                              apt_job_refused_write,
    input  logic          [  CORRECTED_W-1:0] rng_job_ecc_corrected,
    input  logic                              fch_job_stale,
    input  fetch_event_t                      fch_job_event,
    input  write_event_t                      wre_job_event
);

  localparam int unsigned FAULT_SOURCES = 4 + DECOMPRESSORS;

  // Job state
  logic active_q;
  logic armed_q;
  logic aborting_q;
  logic start_q;
  job_desc_t active_desc_q;
  logic active_parity_q;
  logic units_idle;
  logic [1:0] idle_q;
  logic settled;
  logic [2:0] abort_age_q;
  logic closable;
  logic [1:0] closing_q;
  logic complete;
  logic abort_done;
  logic start_now;

  // Register file
  job_desc_t shadow_desc;
  logic shadow_parity;
  logic ctrl_arm;
  logic ctrl_abort;

  // Bitmap
  logic bitmap_sweeping;
  logic bitmap_full;

  // Fault log
  logic [FAULT_SOURCES-1:0] fault_valid;
  fault_record_t [FAULT_SOURCES-1:0] fault_record;
  logic [FAULT_SOURCES-1:0] fault_ready;
  logic log_pop;
  logic log_valid;
  fault_record_t log_head;
  logic log_passed;
  fault_cause_e log_passed_cause;
  logic log_pushed;
  logic log_dropped;

  // Completion needs every unit idle in two consecutive cycles
  assign units_idle = apt_job_idle && cmp_job_idle && wre_job_idle && hdr_job_idle && fch_job_idle
      && (&dcp_job_idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_q <= '0;
    else idle_q <= {idle_q[0], units_idle};
  end

  assign settled  = &idle_q;
  assign closable = active_q && !aborting_q && !ctrl_abort && !start_q && bitmap_full && settled;

  // Own-parity bursts are still taken after the bitmap is full, and the idle
  // flags are two cycles late, so a burst taken just before the switch would
  // run under the next descriptor. We close the aperture first and complete
  // only after it has been closed for two cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) closing_q <= '0;
    else closing_q <= {closing_q[0] && closable, closable};
  end

  // An idle flag misses a request that is handed over in its own cycle, so
  // the abort ends only on samples taken a cycle after it reached the units.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_age_q <= '0;
    else abort_age_q <= {abort_age_q[1:0] & {2{aborting_q}}, aborting_q};
  end

  assign complete = closable && closing_q[1];
  assign abort_done = aborting_q && settled && abort_age_q[2];
  assign start_now = (armed_q || ctrl_arm) && !aborting_q && !ctrl_abort && (!active_q || complete);

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      armed_q <= 1'b0;
      aborting_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      start_q <= start_now;

      if (abort_done) begin
        active_q <= 1'b0;
        armed_q <= 1'b0;
        aborting_q <= 1'b0;
      end else begin
        if (start_now) active_q <= 1'b1;
        else if (complete) active_q <= 1'b0;

        if (start_now || ctrl_abort || aborting_q) armed_q <= 1'b0;
        else if (ctrl_arm) armed_q <= 1'b1;

        if (ctrl_abort) aborting_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_desc_q   <= '0;
      active_parity_q <= 1'b0;
    end else if (start_now) begin
      active_desc_q   <= shadow_desc;
      active_parity_q <= shadow_parity;
    end
  end

  // Outputs to the units
  assign job_desc = active_desc_q;
  assign job_active = active_q;
  assign job_start = start_q;
  // Only the hand-over of new DRAM requests sees the abort in the access
  // cycle of the CTRL write. The units take it from the flop, to keep the APB
  // decode off their paths.
  assign job_abort = aborting_q;
  assign job_abort_issue = aborting_q || ctrl_abort;
  assign job_drain = active_q && bitmap_full;
  assign job_apt_parity = active_parity_q;

  // Accept alone: own parity served, other parity refused as a late repeat.
  // Accept and hold: the frame is written, other parity waits for its job.
  // Hold alone: everything waits (bitmap sweep, closing).
  assign job_apt_accept = active_q && !aborting_q && !bitmap_sweeping && !closing_q[0];
  assign job_apt_hold = active_q && !aborting_q && (bitmap_full || bitmap_sweeping || closing_q[0]);

  bdn_job_bitmap u_bitmap (
      .clk               (clk),
      .rst_n             (rst_n),
      .bitmap_clear      (start_now),
      .width_tiles       (shadow_desc.width_tiles),
      .height_rows       (shadow_desc.height_rows),
      .apt_job_tile_valid(apt_job_tile_valid),
      .apt_job_tile_pos  (apt_job_tile_pos),
      .bitmap_sweeping   (bitmap_sweeping),
      .bitmap_full       (bitmap_full)
  );

  // Fault sources in a fixed order
  assign fault_valid = {
    dcp_job_fault_valid,
    fch_job_fault_valid,
    hdr_job_fault_valid,
    wre_job_fault_valid,
    apt_job_fault_valid
  };
  assign fault_record = {dcp_job_fault, fch_job_fault, hdr_job_fault, wre_job_fault, apt_job_fault};
  assign job_apt_fault_ready = fault_ready[0];
  assign job_wre_fault_ready = fault_ready[1];
  assign job_hdr_fault_ready = fault_ready[2];
  assign job_fch_fault_ready = fault_ready[3];
  assign job_dcp_fault_ready = fault_ready[FAULT_SOURCES-1:4];

  bdn_fault_log #(
      .SOURCES(FAULT_SOURCES)
  ) u_fault_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .log_clear       (start_now),
      .source_valid    (fault_valid),
      .source_fault    (fault_record),
      .source_ready    (fault_ready),
      .log_pop         (log_pop),
      .log_valid       (log_valid),
      .log_head        (log_head),
      .log_passed      (log_passed),
      .log_passed_cause(log_passed_cause),
      .log_pushed      (log_pushed),
      .log_dropped     (log_dropped)
  );

  bdn_job_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .irq                (irq),
      .shadow_desc        (shadow_desc),
      .shadow_parity      (shadow_parity),
      .active_desc        (active_desc_q),
      .active_parity      (active_parity_q),
      .ctrl_arm           (ctrl_arm),
      .ctrl_abort         (ctrl_abort),
      .status_active      (active_q),
      .status_armed       (armed_q),
      .status_drain       (job_drain),
      .status_aborting    (aborting_q),
      .status_parity      (active_q && active_parity_q),
      .event_job_done     (complete),
      .event_abort_done   (abort_done),
      .event_fault_logged (log_pushed),
      .event_log_overflow (log_dropped),
      .count_ecc_corrected(rng_job_ecc_corrected),
      .count_stale        (fch_job_stale),
      .count_illegal_read (apt_job_illegal_read),
      .count_refused_write(apt_job_refused_write),
      .count_fault        (log_passed),
      .count_fault_cause  (log_passed_cause),
      .fetch_event        (fch_job_event),
      .write_event        (wre_job_event),
      .log_valid          (log_valid),
      .log_head           (log_head),
      .log_pop            (log_pop)
  );

endmodule
