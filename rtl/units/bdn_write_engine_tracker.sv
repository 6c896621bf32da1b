// One buffered write of the write engine, from its request to the release of
// its entry. It counts the timeout of each attempt and retries once. A
// response is taken for the current attempt only when its ID matches and the
// engine owes no earlier write on that ID. After the outcome the entry stays
// until every timed-out attempt has been answered or has had one more timeout
// period, which keeps the next record of the tile behind a late write. A retry
// that has not reached the AW stage by the abort is dropped.

module bdn_write_engine_tracker
  import bdn_pkg::*;
#(
    parameter fault_cause_e ERROR_CAUSE   = CAUSE_WRITE_ERROR,
    parameter fault_cause_e TIMEOUT_CAUSE = CAUSE_WRITE_TIMEOUT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic         [TIMEOUT_W-1:0] write_timeout,
    input  logic                         job_abort,
    input  logic                         allocate,
    input  logic                         start_write,
    input  logic                         start_skip,
    output logic                         issue_request,
    input  logic                         issue_grant,
    input  logic                         issue_cancel,
    output logic                         retry,
    input  logic                         burst_push,
    input  logic                         burst_done,
    input  logic                         aw_done,
    input  logic                         issue_taken,
    input  logic         [DRAM_ID_W-1:0] issue_id,
    input  logic                         response_valid,
    input  logic         [DRAM_ID_W-1:0] response_id,
    input  logic                         response_single,
    input  logic                         response_error,
    output logic                         fault_valid,
    output fault_cause_e                 fault_cause,
    output logic                         fault_recovered,
    input  logic                         fault_taken,
    output logic                         outcome_valid,
    output logic                         outcome_ok,
    input  logic                         outcome_taken,
    output logic                         busy,
    output logic                         release_pulse
);

  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_HELD,
    TRACK_REQUEST,
    TRACK_ISSUED,
    TRACK_BUSY,
    TRACK_RETRY,
    TRACK_OUTCOME,
    TRACK_LINGER
  } track_state_e;

  track_state_e state_q;
  track_state_e state_next;
  logic state_enable;
  logic [TIMEOUT_W-1:0] timer_q;
  logic [TIMEOUT_W-1:0] timer_next;
  logic timer_run_q;
  logic timer_run_next;
  logic timer_enable;
  logic timer_expired;
  logic [1:0][DRAM_ID_W-1:0] attempt_id_q;
  logic attempt_q;
  logic id_shared_q;
  logic [1:0] owed_q;
  logic [1:0] owed_next;
  logic [1:0] burst_count_q;
  logic fault_valid_q;
  fault_cause_e fault_cause_q;
  logic fault_recovered_q;
  logic fault_set;
  fault_cause_e fault_set_cause;
  logic fault_set_recovered;
  logic outcome_ok_q;
  logic outcome_set;
  logic outcome_set_ok;
  logic active_response;
  logic [1:0] stale_response;
  logic attempt_failed;
  logic retry_allowed;
  logic retry_end;
  logic releasable;

  assign issue_request = (state_q == TRACK_REQUEST);
  assign retry = attempt_q;
  assign fault_valid = fault_valid_q;
  assign fault_cause = fault_cause_q;
  assign fault_recovered = fault_recovered_q;
  assign outcome_valid = (state_q == TRACK_OUTCOME);
  assign outcome_ok = outcome_ok_q;
  assign busy = (state_q != TRACK_IDLE);

  // Attempt events
  assign timer_expired = timer_run_q && (timer_q == '0);
  assign active_response = response_valid && response_single && (state_q == TRACK_BUSY) &&
      (response_id == attempt_id_q[attempt_q]) && !id_shared_q;
  assign attempt_failed = (state_q == TRACK_BUSY) &&
      ((active_response && response_error) || (!active_response && timer_expired));
  assign retry_allowed = !attempt_q && !job_abort;
  assign releasable = (owed_q == '0) && !fault_valid_q && (burst_count_q == '0);
  assign release_pulse = (state_q == TRACK_LINGER) && releasable;

  always_comb begin
    state_next          = state_q;
    state_enable        = 1'b0;
    timer_next          = timer_q;
    timer_run_next      = timer_run_q;
    timer_enable        = 1'b0;
    owed_next           = owed_q;
    fault_set           = 1'b0;
    fault_set_cause     = ERROR_CAUSE;
    fault_set_recovered = 1'b0;
    outcome_set         = 1'b0;
    outcome_set_ok      = 1'b0;
    retry_end           = 1'b0;

    // Timer
    if (timer_run_q && (timer_q != '0)) begin
      timer_next   = timer_q - 1'b1;
      timer_enable = 1'b1;
    end

    // Late answers of timed-out attempts
    for (int attempt = 0; attempt < 2; attempt++) begin
      if (stale_response[attempt]) owed_next[attempt] = 1'b0;
    end

    unique case (state_q)
      TRACK_IDLE, TRACK_HELD: begin
        if (start_write) begin
          state_next   = TRACK_REQUEST;
          state_enable = 1'b1;
        end else if (start_skip) begin
          state_next     = TRACK_OUTCOME;
          state_enable   = 1'b1;
          outcome_set    = 1'b1;
          outcome_set_ok = 1'b1;
        end else if (allocate) begin
          state_next   = TRACK_HELD;
          state_enable = 1'b1;
        end
      end
      TRACK_REQUEST: begin
        if (issue_grant) begin
          state_next   = TRACK_ISSUED;
          state_enable = 1'b1;
        end else if (attempt_q && job_abort) begin
          retry_end = 1'b1;
        end
      end
      TRACK_ISSUED: begin
        if (aw_done) begin
          state_next     = TRACK_BUSY;
          state_enable   = 1'b1;
          timer_next     = write_timeout;
          timer_run_next = 1'b1;
          timer_enable   = 1'b1;
        end else if (issue_cancel) begin
          retry_end = 1'b1;
        end
      end
      TRACK_BUSY: begin
        if (active_response && !response_error) begin
          state_next     = TRACK_OUTCOME;
          state_enable   = 1'b1;
          outcome_set    = 1'b1;
          outcome_set_ok = 1'b1;
        end else if (attempt_failed) begin
          fault_set           = 1'b1;
          fault_set_cause     = active_response ? ERROR_CAUSE : TIMEOUT_CAUSE;
          fault_set_recovered = retry_allowed;
          if (retry_allowed) begin
            state_next = TRACK_RETRY;
          end else begin
            state_next  = TRACK_OUTCOME;
            outcome_set = 1'b1;
          end
          state_enable = 1'b1;
        end
        if (active_response || attempt_failed) begin
          timer_run_next = 1'b0;
          timer_enable   = 1'b1;
        end
        if (!active_response && timer_expired) owed_next[attempt_q] = 1'b1;
      end
      TRACK_RETRY: begin
        // The retry waits for the first fault record to leave, so one record
        // slot per entry is enough.
        if (!fault_valid_q) begin
          if (job_abort) begin
            retry_end = 1'b1;
          end else begin
            state_next   = TRACK_REQUEST;
            state_enable = 1'b1;
          end
        end
      end
      TRACK_OUTCOME: begin
        if (outcome_taken) begin
          state_next   = TRACK_LINGER;
          state_enable = 1'b1;
          if (owed_q != '0) begin
            timer_next     = write_timeout;
            timer_run_next = 1'b1;
            timer_enable   = 1'b1;
          end
        end
      end
      TRACK_LINGER: begin
        if (timer_expired) begin
          owed_next      = '0;
          timer_run_next = 1'b0;
          timer_enable   = 1'b1;
        end
        if (releasable) begin
          state_next   = TRACK_IDLE;
          state_enable = 1'b1;
        end
      end
      default: begin
        state_next   = TRACK_IDLE;
        state_enable = 1'b1;
      end
    endcase

    // A retry stopped by the abort logs the cause of its first attempt again,
    // unrecovered. The first record has left by then, so its slot is free.
    if (retry_end) begin
      fault_set           = 1'b1;
      fault_set_cause     = fault_cause_q;
      fault_set_recovered = 1'b0;
      state_next          = TRACK_OUTCOME;
      state_enable        = 1'b1;
      outcome_set         = 1'b1;
    end
  end

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= TRACK_IDLE;
      timer_q     <= '0;
      timer_run_q <= 1'b0;
      owed_q      <= '0;
    end else begin
      if (state_enable) state_q <= state_next;
      if (timer_enable) begin
        timer_q     <= timer_next;
        timer_run_q <= timer_run_next;
      end
      if (owed_next != owed_q) owed_q <= owed_next;
    end
  end

  // A response on the ID of a timed-out attempt ends its wait. It may belong
  // to another write on a shared ID, which only shortens the linger.
  always_comb begin
    for (int attempt = 0; attempt < 2; attempt++) begin
      stale_response[attempt] = response_valid && owed_q[attempt] &&
          (response_id == attempt_id_q[attempt]);
    end
  end

  // Attempt and its ID. Once a later write takes the same ID, a response that
  // looks single may be that write's, so the attempt can then only time out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_id_q <= '0;
      attempt_q    <= 1'b0;
      id_shared_q  <= 1'b0;
    end else begin
      if ((state_q == TRACK_REQUEST) && issue_grant) begin
        attempt_id_q[attempt_q] <= issue_id;
        id_shared_q             <= 1'b0;
      end else if (issue_taken && (issue_id == attempt_id_q[attempt_q])) begin
        id_shared_q <= 1'b1;
      end
      if (start_write && ((state_q == TRACK_IDLE) || (state_q == TRACK_HELD))) begin
        attempt_q <= 1'b0;
      end else if ((state_q == TRACK_RETRY) && (state_next == TRACK_REQUEST)) begin
        attempt_q <= 1'b1;
      end
    end
  end

  // Write bursts still queued on the W channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_count_q <= '0;
    end else if (burst_push != burst_done) begin
      burst_count_q <= burst_push ? burst_count_q + 1'b1 : burst_count_q - 1'b1;
    end
  end

  // Fault record and outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q     <= 1'b0;
      fault_cause_q     <= CAUSE_NONE;
      fault_recovered_q <= 1'b0;
      outcome_ok_q      <= 1'b0;
    end else begin
      if (fault_set) begin
        fault_valid_q     <= 1'b1;
        fault_cause_q     <= fault_set_cause;
        fault_recovered_q <= fault_set_recovered;
      end else if (fault_taken) begin
        fault_valid_q <= 1'b0;
      end
      if (outcome_set) outcome_ok_q <= outcome_set_ok;
    end
  end

endmodule
