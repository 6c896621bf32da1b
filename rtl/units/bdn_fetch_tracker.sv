// DRAM read channel of the fetch engine. Thirty-two trackers carry header
// rows, prefetch fills, miss reads and verify reads, each ending exactly once
// with its last beat or a timeout. Beats and timeouts pass one per cycle through a single
// event register, which feeds the header manager, the ring fill port and the
// fault queue, and which the other submodules watch for read ends.

module bdn_fetch_tracker
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
#(
    parameter int unsigned TRACKER_COUNT = TRACKERS
) (
    input logic      clk,
    input logic      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // bases and the timeout only
    input job_desc_t job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      job_abort_issue,

    // Read requests
    input  logic          prefetch_tracker_valid,
    input  read_request_t prefetch_tracker_request,
    output logic          tracker_prefetch_ready,
    input  logic          miss_tracker_valid,
    input  read_request_t miss_tracker_request,
    output logic          tracker_miss_ready,
    input  logic          verify_tracker_valid,
    input  read_request_t verify_tracker_request,
    output logic          tracker_verify_ready,

    // Fault marks written to the index, from their own register
    input logic         index_mark_valid,
    input tile_pos_t    index_mark_pos,
    input fault_cause_e index_mark_cause,

    // DRAM read channel
    output logic [  DRAM_ID_W-1:0] m_axi_arid,
    output logic [DRAM_ADDR_W-1:0] m_axi_araddr,
    output logic [            7:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    input  logic [  DRAM_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,

    // Read events
    output fetch_event_t tracker_read_event,
    output logic         tracker_event_fire,
    output read_event_t  tracker_event,
    output logic         fch_hdr_beat_valid,
    output header_beat_t fch_hdr_beat,
    output logic         fch_rng_fill_valid,
    output fill_word_t   fch_rng_fill_word,
    input  logic         rng_fch_fill_ready,

    // Faults and counters
    output logic          fch_job_fault_valid,
    output fault_record_t fch_job_fault,
    input  logic          job_fch_fault_ready,
    output logic          fch_job_stale,

    // Retirement check
    input  logic             retire_plane,
    input  logic [ROW_W-1:0] retire_upto,
    output logic             tracker_retire_busy,

    output logic tracker_idle
);

  localparam int unsigned R_W = 1 + DRAM_ID_W + AXI_DATA_W + 2 + 1;

  // Tracker state
  logic [TRACKER_COUNT-1:0] busy_q;
  logic [TRACKER_COUNT-1:0] issued_q;
  logic [TRACKER_COUNT-1:0] expired_q;
  logic [TRACKER_COUNT-1:0] quarantine_q;
  logic [TRACKER_COUNT-1:0] generation_q;
  logic [TRACKER_COUNT-1:0] error_q;
  logic [TRACKER_COUNT-1:0][1:0] drop_q;
  logic [TRACKER_COUNT-1:0] port_open_q;
  logic [TRACKER_COUNT-1:0] port_burst_q;
  logic [TRACKER_COUNT-1:0][TIMEOUT_W-1:0] timer_q;
  logic [TRACKER_COUNT-1:0][WORD_INDEX_W-1:0] beat_q;
  read_request_t [TRACKER_COUNT-1:0] info_q;

  // Request side
  logic request_valid;
  read_request_t request;
  logic [TRACKER_COUNT-1:0] tracker_free;
  logic [TRACKER_W-1:0] free_tracker;
  logic free_found;
  logic ar_load;
  logic request_open;
  logic request_fire;
  logic ar_fire;
  logic [TRACKER_W-1:0] ar_tracker;
  logic [DRAM_ADDR_W-1:0] request_addr;
  logic [7:0] request_len;
  read_kind_e ar_kind_q;
  logic [SECTORS_W-1:0] ar_sectors_q;

  // Response side
  logic running_q;
  logic port_fire;
  logic [TRACKER_W-1:0] port_tracker;
  logic port_generation;
  logic port_drop;
  logic [TRACKER_COUNT-1:0] port_here;
  logic [TRACKER_COUNT-1:0] port_take;
  logic [TRACKER_COUNT-1:0] burst_on;
  logic r_room;
  logic r_valid;
  logic [R_W-1:0] r_data;
  logic r_ready;
  logic [DRAM_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_beat;
  /* verilator lint_off UNUSEDSIGNAL */  // EXOKAY never answers a normal read
  logic [1:0] r_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic r_last;
  logic r_dropped;
  logic [TRACKER_W-1:0] r_tracker;
  logic r_generation;
  logic r_match;
  logic r_pop;
  logic r_take;
  logic r_stale_end;

  logic [TRACKER_W-1:0] timeout_tracker;
  logic timeout_found;
  logic timeout_take;
  logic timeout_end;
  logic [TRACKER_COUNT-1:0] expire;

  logic [TRACKER_COUNT-1:0] mark_hit;
  logic event_mark_hit;

  logic event_valid_q;
  read_event_t event_q;
  logic event_load;
  read_event_t event_next;
  logic event_needs_fault;
  logic event_stall;

  logic fault_push_ready;
  logic [2:0] fault_count;
  fault_record_t fault_push;
  logic stale_q;

  // Request arbitration, misses first, verify reads ahead of prefetch
  assign request_valid = miss_tracker_valid || verify_tracker_valid || prefetch_tracker_valid;
  assign request = miss_tracker_valid ? miss_tracker_request
      : verify_tracker_valid ? verify_tracker_request : prefetch_tracker_request;
  assign tracker_free = ~busy_q & ~quarantine_q;

  always_comb begin
    free_found   = 1'b0;
    free_tracker = '0;
    for (int t = TRACKER_COUNT - 1; t >= 0; t--) begin
      if (tracker_free[t]) begin
        free_found   = 1'b1;
        free_tracker = TRACKER_W'(t);
      end
    end
  end

  // The sources see the abort a cycle after the CTRL write, so the hand-over
  // is closed from the write itself
  assign ar_load = !m_axi_arvalid || m_axi_arready;
  assign request_open = free_found && ar_load && !job_abort_issue;
  assign request_fire = request_valid && request_open;
  assign tracker_miss_ready = request_open;
  assign tracker_verify_ready = request_open && !miss_tracker_valid;
  assign tracker_prefetch_ready = request_open && !miss_tracker_valid && !verify_tracker_valid;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign ar_tracker = m_axi_arid[DRAM_ID_W-1:1];

  // Burst address and length
  always_comb begin
    logic [BASE_W-1:0] base;
    logic [22:0] offset;
    base = job_desc.reference_data_base[request.pos.plane];
    offset = {request.pos.row, request.pos.col, 8'h00};
    request_len = {4'd0, request.header.sectors, 1'b0} - 8'd1;
    unique case (request.kind)
      READ_HEADER_ROW: begin
        base = job_desc.reference_header_base[request.pos.plane];
        offset = 23'({request.pos.row, 7'h00});
        request_len = 8'd7;
      end
      READ_MISS_HEADER: begin
        base = job_desc.reference_header_base[request.pos.plane];
        offset = 23'({request.pos.row, request.pos.col[5:3], 4'h0});
        request_len = 8'd0;
      end
      default: ;
    endcase
    request_addr = {base, 12'h000} + DRAM_ADDR_W'(offset);
  end

  // Address channel
  assign m_axi_arsize  = AXI_SIZE_16;
  assign m_axi_arburst = AXI_BURST_INCR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (ar_load) begin
      m_axi_arvalid <= request_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arid   <= '0;
      m_axi_araddr <= '0;
      m_axi_arlen  <= '0;
      ar_kind_q    <= READ_HEADER_ROW;
      ar_sectors_q <= '0;
    end else if (request_fire) begin
      m_axi_arid   <= {free_tracker, generation_q[free_tracker]};
      m_axi_araddr <= request_addr;
      m_axi_arlen  <= request_len;
      ar_kind_q    <= request.kind;
      ar_sectors_q <= request.header.sectors;
    end
  end

  // Bandwidth events at the address handshake
  always_comb begin
    tracker_read_event = '0;
    tracker_read_event.record_read = ar_fire
        && (ar_kind_q == READ_FILL || ar_kind_q == READ_MISS_DATA || ar_kind_q == READ_VERIFY);
    tracker_read_event.record_sectors = ar_sectors_q;
    tracker_read_event.header_read = ar_fire
        && (ar_kind_q == READ_HEADER_ROW || ar_kind_q == READ_MISS_HEADER);
  end

  // Response skid, closed while reset is asserted
  assign m_axi_rready = running_q && r_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Stale beats are told apart at the port. A second copy of a response can
  // sit in the skid while the tracker's new read is accepted, and would match
  // that read by the time it leaves. The port therefore takes beats for a
  // read only from its AR to its last beat or its timeout, whatever the
  // tracker behind the skid still waits for. A burst dropped at its first
  // beat is dropped to its last, because a copy can also go on after the new
  // AR, and so is the rest of a read's own burst once the read has timed out.
  // The drop flags are kept per generation, because the stale bursts of both
  // generations of one tracker may arrive interleaved.
  assign port_fire = m_axi_rvalid && m_axi_rready;
  assign port_tracker = m_axi_rid[DRAM_ID_W-1:1];
  assign port_generation = m_axi_rid[0];
  assign port_drop = !port_open_q[port_tracker]
      || (generation_q[port_tracker] != port_generation)
      || drop_q[port_tracker][port_generation];

  always_comb begin
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      port_here[t] = port_fire && (port_tracker == TRACKER_W'(t));
      port_take[t] = port_here[t] && !port_drop;
      burst_on[t]  = port_take[t] ? !m_axi_rlast : port_burst_q[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q  <= '0;
      port_burst_q <= '0;
      drop_q       <= '0;
    end else begin
      for (int t = 0; t < TRACKER_COUNT; t++) begin
        if (ar_fire && (ar_tracker == TRACKER_W'(t))) begin
          port_open_q[t] <= 1'b1;
        end else if (expire[t] || (port_take[t] && m_axi_rlast)) begin
          port_open_q[t] <= 1'b0;
        end

        if (expire[t]) port_burst_q[t] <= 1'b0;
        else if (port_take[t]) port_burst_q[t] <= !m_axi_rlast;

        for (int g = 0; g < 2; g++) begin
          if (expire[t] && burst_on[t] && (generation_q[t] == 1'(g))) begin
            drop_q[t][g] <= 1'b1;
          end else if (port_here[t] && port_drop && (port_generation == 1'(g))) begin
            drop_q[t][g] <= !m_axi_rlast;
          end
        end
      end
    end
  end

  bdn_skid #(
      .WIDTH(R_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid && running_q),
      .in_data  ({port_drop, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .in_ready (r_room),
      .out_valid(r_valid),
      .out_data (r_data),
      .out_ready(r_ready)
  );

  assign {r_dropped, r_id, r_beat, r_resp, r_last} = r_data;
  assign r_tracker = r_id[DRAM_ID_W-1:1];
  assign r_generation = r_id[0];
  assign r_match = busy_q[r_tracker] && issued_q[r_tracker] && !expired_q[r_tracker]
      && (generation_q[r_tracker] == r_generation) && !r_dropped;

  // Timeouts take the event register ahead of beats
  always_comb begin
    timeout_found   = 1'b0;
    timeout_tracker = '0;
    for (int t = TRACKER_COUNT - 1; t >= 0; t--) begin
      if (expired_q[t]) begin
        timeout_found   = 1'b1;
        timeout_tracker = TRACKER_W'(t);
      end
    end
  end

  assign event_load = !event_valid_q || !event_stall;
  assign timeout_take = timeout_found && event_load;
  assign r_take = r_valid && r_match && event_load && !timeout_found;
  assign r_pop = r_take || (r_valid && !r_match);
  assign r_ready = r_pop;
  assign r_stale_end = r_valid && !r_match && r_last;

  // Expiry, shared by the timers and the port. A read is timed at the port
  // only, from its AR to its last beat there, so a last beat that waits in
  // the skid or behind the event register can no longer expire.
  always_comb begin
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      expire[t] = port_open_q[t] && (timer_q[t] == '0)
          && !(ar_fire && (ar_tracker == TRACKER_W'(t)));
    end
  end

  assign timeout_end = timeout_take && ((info_q[timeout_tracker].kind != READ_HEADER_ROW)
      || (beat_q[timeout_tracker] == WORD_INDEX_W'(7)));

  // Marks of fills in flight. A mark written to the index after the walk
  // would be overwritten by the fill end, so the fill takes it along, also in
  // the cycle its last beat is taken and while that beat waits in the event
  // register. Marks taken once the last event is in the event register wait
  // in the fetch engine instead, so none reaches a fill end further on.
  always_comb begin
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      mark_hit[t] = index_mark_valid && busy_q[t] && info_q[t].kind == READ_FILL
          && info_q[t].pos == index_mark_pos;
    end
  end

  assign event_mark_hit = index_mark_valid && event_valid_q && event_q.kind == READ_FILL
      && event_q.pos == index_mark_pos;

  always_comb begin
    logic [TRACKER_W-1:0] source;
    logic header_kind;
    source = timeout_take ? timeout_tracker : r_tracker;
    header_kind = (info_q[source].kind == READ_HEADER_ROW)
        || (info_q[source].kind == READ_MISS_HEADER);
    event_next.kind = info_q[source].kind;
    event_next.pos = info_q[source].pos;
    event_next.header = info_q[source].header;
    event_next.sector = info_q[source].sector;
    event_next.entry = info_q[source].entry;
    event_next.marked = info_q[source].marked || mark_hit[source];
    event_next.mark_cause = mark_hit[source] ? index_mark_cause : info_q[source].mark_cause;
    event_next.beat = beat_q[source];
    event_next.data = r_beat;
    if (timeout_take) begin
      event_next.has_data = 1'b0;
      event_next.beat_error = 1'b1;
      event_next.last = timeout_end;
      event_next.failed = 1'b1;
      event_next.cause = header_kind ? CAUSE_HEADER_READ : CAUSE_READ_TIMEOUT;
    end else begin
      event_next.has_data = 1'b1;
      event_next.beat_error = r_resp[1];
      event_next.last = r_last;
      event_next.failed = r_last && (error_q[source] || r_resp[1]);
      event_next.cause = header_kind ? CAUSE_HEADER_READ : CAUSE_READ_ERROR;
    end
  end

  // Tracker state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= '0;
      issued_q     <= '0;
      expired_q    <= '0;
      quarantine_q <= '0;
      generation_q <= '0;
      error_q      <= '0;
      timer_q      <= '0;
      beat_q       <= '0;
    end else begin
      for (int t = 0; t < TRACKER_COUNT; t++) begin
        logic allocate;
        logic beat_here;
        logic timeout_here;
        logic issue_here;
        allocate = request_fire && (free_tracker == TRACKER_W'(t));
        beat_here = r_take && (r_tracker == TRACKER_W'(t));
        timeout_here = timeout_take && (timeout_tracker == TRACKER_W'(t));
        issue_here = ar_fire && (ar_tracker == TRACKER_W'(t));

        if (allocate) begin
          busy_q[t]   <= 1'b1;
          issued_q[t] <= 1'b0;
          error_q[t]  <= 1'b0;
          beat_q[t]   <= '0;
        end else if (beat_here) begin
          beat_q[t] <= beat_q[t] + 1'b1;
          if (r_resp[1]) error_q[t] <= 1'b1;
          if (r_last) begin
            busy_q[t]   <= 1'b0;
            issued_q[t] <= 1'b0;
          end
        end else if (timeout_here) begin
          beat_q[t] <= beat_q[t] + 1'b1;
          if (timeout_end) begin
            busy_q[t]    <= 1'b0;
            issued_q[t]  <= 1'b0;
            expired_q[t] <= 1'b0;
          end
        end

        // Timer and quarantine. A timed-out tracker flips its generation at
        // once, so the rest of its late response is dropped as stale. Both
        // count only the cycles in which RREADY is high, because DRAM cannot
        // answer while we hold the channel (a stalled event register fills
        // the skid and lowers RREADY).
        if (issue_here) begin
          issued_q[t] <= 1'b1;
          timer_q[t]  <= job_desc.read_timeout;
        end else if (port_open_q[t]) begin
          if (expire[t]) begin
            expired_q[t]    <= 1'b1;
            quarantine_q[t] <= 1'b1;
            generation_q[t] <= !generation_q[t];
            timer_q[t]      <= job_desc.read_timeout;
          end else if (m_axi_rready) begin
            timer_q[t] <= timer_q[t] - 1'b1;
          end
        end else if (quarantine_q[t]) begin
          if (timer_q[t] == '0) quarantine_q[t] <= 1'b0;
          else if (m_axi_rready) timer_q[t] <= timer_q[t] - 1'b1;
        end

        if (r_stale_end && (r_tracker == TRACKER_W'(t)) && quarantine_q[t]
            && (r_generation != generation_q[t])) begin
          quarantine_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      if (request_fire && (free_tracker == TRACKER_W'(t))) begin
        info_q[t] <= request;
      end else if (mark_hit[t]) begin
        info_q[t].marked     <= 1'b1;
        info_q[t].mark_cause <= index_mark_cause;
      end
    end
  end

  // Event register
  assign event_needs_fault = event_q.last && event_q.failed
      && ((event_q.kind == READ_FILL) || (event_q.kind == READ_MISS_DATA));
  assign event_stall = (event_q.kind == READ_FILL && event_q.has_data && !rng_fch_fill_ready)
      || (event_needs_fault && !fault_push_ready);
  assign tracker_event_fire = event_valid_q && !event_stall;

  always_comb begin
    tracker_event = event_q;
    if (event_mark_hit) begin
      tracker_event.marked = 1'b1;
      tracker_event.mark_cause = index_mark_cause;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else if (event_load) begin
      event_valid_q <= timeout_take || r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (event_load && (timeout_take || r_take)) begin
      event_q <= event_next;
    end else if (event_mark_hit) begin
      event_q.marked     <= 1'b1;
      event_q.mark_cause <= index_mark_cause;
    end
  end

  // Header beats, row reads and miss beats alike
  assign fch_hdr_beat_valid = tracker_event_fire
      && (event_q.kind == READ_HEADER_ROW || event_q.kind == READ_MISS_HEADER);

  always_comb begin
    fch_hdr_beat.plane = event_q.pos.plane;
    fch_hdr_beat.row   = event_q.pos.row;
    fch_hdr_beat.beat  = event_q.beat[2:0];
    fch_hdr_beat.miss  = 1'b0;
    fch_hdr_beat.error = event_q.beat_error;
    fch_hdr_beat.cause = event_q.beat_error ? CAUSE_HEADER_READ : CAUSE_NONE;
    fch_hdr_beat.data  = event_q.data;
    if (event_q.kind == READ_MISS_HEADER) begin
      fch_hdr_beat.beat = event_q.pos.col[5:3];
      fch_hdr_beat.miss = 1'b1;
    end
  end

  // Prefetch fill beats go straight into the ring. A failed last beat that
  // waits for the fault queue is not offered, because the ring would take it
  // again in every cycle it waits and count one written fill for each.
  assign fch_rng_fill_valid = event_valid_q && event_q.kind == READ_FILL && event_q.has_data
      && !(event_needs_fault && !fault_push_ready);
  assign fch_rng_fill_word = '{
          plane: event_q.pos.plane,
          sector: event_q.sector,
          index: event_q.beat,
          data: event_q.data,
          last: event_q.last
      };

  // Faults
  assign fault_push = '{
          recovered: 1'b0,
          cause: event_q.cause,
          tag: job_desc.reference_tag,
          pos: event_q.pos
      };

  bdn_fifo #(
      .WIDTH($bits(fault_record_t)),
      .DEPTH(4)
  ) u_fault_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tracker_event_fire && event_needs_fault),
      .push_data (fault_push),
      .push_ready(fault_push_ready),
      .pop_valid (fch_job_fault_valid),
      .pop_data  (fch_job_fault),
      .pop_ready (job_fch_fault_ready),
      .count     (fault_count)
  );

  // One count per stale response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_q <= 1'b0;
    else stale_q <= r_stale_end;
  end

  assign fch_job_stale = stale_q;

  // Fills still owed to rows about to be retired
  always_comb begin
    tracker_retire_busy = event_valid_q && event_q.kind == READ_FILL
        && event_q.pos.plane == retire_plane && event_q.pos.row <= retire_upto;
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      if (busy_q[t] && info_q[t].kind == READ_FILL && info_q[t].pos.plane == retire_plane
          && info_q[t].pos.row <= retire_upto) begin
        tracker_retire_busy = 1'b1;
      end
    end
  end

  // A quarantined tracker has already ended its read. A beat waiting in the
  // response skid with no busy tracker is stale and is dropped without
  // effect, so it does not count as work. Counting it would raise the unit
  // again after a drain whenever late data of a timed-out read arrived.
  assign tracker_idle = (busy_q == '0) && !event_valid_q && (fault_count == '0);

endmodule
