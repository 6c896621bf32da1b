// Verify reads of records whose prefix disagrees with their header. Requests
// from the two decompressors wait in a small queue, and each one reads the
// tile's slot once more through the tracker pool with the sector count that
// its prefix implies. A CRC over the returned words that matches the record's
// CRC field means the header was wrong (cause header), anything else means
// the record was (cause length). We keep one verify read open at a time,
// because this is a rare error path with no throughput figure.

module bdn_fetch_verify
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the reference tag only
    input job_desc_t job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      job_abort,

    // Decompressors
    input  logic            [DECOMPRESSORS-1:0] dcp_fch_verify_valid,
    input  verify_request_t [DECOMPRESSORS-1:0] dcp_fch_verify,
    output logic            [DECOMPRESSORS-1:0] fch_dcp_verify_ready,

    // Tracker pool
    output logic          verify_tracker_valid,
    output read_request_t verify_tracker_request,
    input  logic          tracker_verify_ready,
    input  logic          tracker_event_fire,
    /* verilator lint_off UNUSEDSIGNAL */  // beat data and end flags only
    input  read_event_t   tracker_event,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fault record and index mark
    output logic          verify_fault_valid,
    output fault_record_t verify_fault,
    input  logic          verify_fault_ready,
    output logic          verify_mark_valid,
    output tile_pos_t     verify_mark_pos,
    output fault_cause_e  verify_mark_cause,
    input  logic          verify_mark_ready,

    output logic verify_idle
);

  localparam int unsigned VERIFY_DEPTH = 4;
  localparam int unsigned VERIFY_COUNT_W = $clog2(VERIFY_DEPTH + 1);

  typedef enum logic [2:0] {
    VERIFY_IDLE   = 3'd0,
    VERIFY_ISSUE  = 3'd1,
    VERIFY_READ   = 3'd2,
    VERIFY_DECIDE = 3'd3,
    VERIFY_REPORT = 3'd4
  } verify_state_e;

  verify_state_e state_q;
  verify_request_t current_q;

  // Request queue, the two decompressors taking turns on a tie
  logic push_pick;
  logic push_valid;
  logic push_ready;
  logic turn_q;
  logic queue_valid;
  verify_request_t queue_head;
  logic queue_pop;
  logic [VERIFY_COUNT_W-1:0] queue_count;

  logic running_q;

  // Ready rises a cycle after reset, so no request is taken while in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  assign push_valid = running_q && |dcp_fch_verify_valid;
  assign push_pick = dcp_fch_verify_valid[1] && (!dcp_fch_verify_valid[0] || turn_q);
  assign fch_dcp_verify_ready[0] = running_q && push_ready && !push_pick;
  assign fch_dcp_verify_ready[1] = running_q && push_ready && push_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_q <= 1'b0;
    else if (push_valid && push_ready) turn_q <= !push_pick;
  end

  bdn_fifo #(
      .WIDTH($bits(verify_request_t)),
      .DEPTH(VERIFY_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (dcp_fch_verify[push_pick]),
      .push_ready(push_ready),
      .pop_valid (queue_valid),
      .pop_data  (queue_head),
      .pop_ready (queue_pop),
      .count     (queue_count)
  );

  assign queue_pop = (state_q == VERIFY_IDLE);

  // Read request
  assign verify_tracker_valid = (state_q == VERIFY_ISSUE) && !job_abort;

  always_comb begin
    verify_tracker_request = '0;
    verify_tracker_request.kind = READ_VERIFY;
    verify_tracker_request.pos = current_q.pos;
    verify_tracker_request.header.sectors = current_q.sectors;
  end

  // Beats and the timeout end, one register stage ahead of the CRC
  logic beat_valid_s1;
  logic beat_data_s1;
  logic beat_first_s1;
  logic beat_last_s1;
  logic beat_failed_s1;
  logic [WORD_W-1:0] beat_word_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_s1 <= 1'b0;
    else beat_valid_s1 <= tracker_event_fire && tracker_event.kind == READ_VERIFY;
  end

  always_ff @(posedge clk) begin
    if (tracker_event_fire && tracker_event.kind == READ_VERIFY) begin
      beat_data_s1   <= tracker_event.has_data;
      beat_first_s1  <= tracker_event.beat == '0;
      beat_last_s1   <= tracker_event.last;
      beat_failed_s1 <= tracker_event.beat_error || tracker_event.failed;
      beat_word_s1   <= tracker_event.data;
    end
  end

  // CRC with the CRC field read as zero
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] field_q;
  logic failed_q;
  logic [CRC_W-1:0] crc_start;
  logic [WORD_W-1:0] crc_data;

  assign crc_start = beat_first_s1 ? crc_seed(current_q.pos, job_desc.reference_tag) : crc_q;
  assign crc_data = beat_first_s1 ? {beat_word_s1[WORD_W-1:64], 16'h0000, beat_word_s1[47:0]}
      : beat_word_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q    <= '0;
      field_q  <= '0;
      failed_q <= 1'b0;
    end else if (state_q == VERIFY_ISSUE) begin
      failed_q <= 1'b0;
    end else if (beat_valid_s1) begin
      if (beat_data_s1) crc_q <= crc_word_parallel(crc_start, crc_data);
      if (beat_data_s1 && beat_first_s1) field_q <= beat_word_s1[63:48];
      if (beat_failed_s1) failed_q <= 1'b1;
    end
  end

  // Sequence
  fault_cause_e cause_q;
  logic fault_pending_q;
  logic mark_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= VERIFY_IDLE;
      current_q       <= '0;
      cause_q         <= CAUSE_NONE;
      fault_pending_q <= 1'b0;
      mark_pending_q  <= 1'b0;
    end else begin
      unique case (state_q)
        VERIFY_IDLE: begin
          if (queue_valid) begin
            current_q <= queue_head;
            state_q   <= VERIFY_ISSUE;
          end
        end
        // An abort cancels a read that has not been issued, and the record
        // goes out as a length fault with no mark
        VERIFY_ISSUE: begin
          if (job_abort) begin
            cause_q         <= CAUSE_LENGTH;
            fault_pending_q <= 1'b1;
            state_q         <= VERIFY_REPORT;
          end else if (tracker_verify_ready) begin
            state_q <= VERIFY_READ;
          end
        end
        VERIFY_READ: begin
          if (beat_valid_s1 && beat_last_s1) state_q <= VERIFY_DECIDE;
        end
        VERIFY_DECIDE: begin
          cause_q         <= (failed_q || crc_q != field_q) ? CAUSE_LENGTH : CAUSE_HEADER;
          fault_pending_q <= 1'b1;
          mark_pending_q  <= 1'b1;
          state_q         <= VERIFY_REPORT;
        end
        VERIFY_REPORT: begin
          if (verify_fault_ready) fault_pending_q <= 1'b0;
          if (verify_mark_ready) mark_pending_q <= 1'b0;
          if ((!fault_pending_q || verify_fault_ready) && (!mark_pending_q || verify_mark_ready)) begin
            state_q <= VERIFY_IDLE;
          end
        end
        default: state_q <= VERIFY_IDLE;
      endcase
    end
  end

  // Outputs
  assign verify_fault_valid = fault_pending_q;
  assign verify_fault = '{
          recovered: 1'b0,
          cause: cause_q,
          tag: job_desc.reference_tag,
          pos: current_q.pos
      };
  assign verify_mark_valid = mark_pending_q;
  assign verify_mark_pos = current_q.pos;
  assign verify_mark_cause = cause_q;

  assign verify_idle = (state_q == VERIFY_IDLE) && (queue_count == '0);

endmodule
