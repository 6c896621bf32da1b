// Formal harness of the write engine, built with two record entries, two line
// slots, a pool of at most four write IDs and IDs that expire after two write
// timeouts

module bdn_write_engine_formal
  import bdn_pkg::*;
#(
    parameter int unsigned IDS           = 4,
    parameter int unsigned WRITE_TIMEOUT = 3,
    parameter int unsigned REUSE_PERIODS = 2
) (
    input logic                         clk,
    input logic                         job_abort,
    input logic                         job_abort_issue,
    input logic                         cmp_wre_valid,
    input record_word_t                 cmp_wre_word,
    input logic                         record_tile,
    input logic                         hdr_wre_ready,
    input logic                         hdr_wre_valid,
    input header_line_t                 hdr_wre_line,
    input logic                         m_axi_awready,
    input logic                         m_axi_wready,
    input logic         [DRAM_ID_W-1:0] m_axi_bid,
    input logic         [          1:0] m_axi_bresp,
    input logic                         m_axi_bvalid,
    input logic                         job_wre_fault_ready
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned LINE_SLOTS = 2;
  localparam int unsigned COUNT_W = 3;
  localparam logic [COUNT_W-1:0] Many = '1;
  // Records go to columns 0 and 1 of luma row 0, and column 0 is watched
  localparam logic [DRAM_ADDR_W-1:0] WatchSlot = DRAM_ADDR_W'('h2000);
  // Cycles since the last AW of an ID, counted as far as the engine's expiry
  localparam int unsigned AGE_LIMIT = (REUSE_PERIODS + 1) * (WRITE_TIMEOUT + 1) + 1;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);

  logic rst_n;
  job_desc_t job_desc;

  logic wre_hdr_valid;
  data_ack_t wre_hdr_ack;
  logic [DRAM_ID_W-1:0] m_axi_awid;
  logic [DRAM_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic m_axi_awvalid;
  logic m_axi_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic wre_cmp_ready;
  logic wre_hdr_ready;
  logic wre_hdr_done_valid;
  logic wre_hdr_done_ok;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic wre_job_fault_valid;
  fault_record_t wre_job_fault;
  logic wre_job_idle;
  write_event_t wre_job_event;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job_desc = '0;
    job_desc.width_tiles = WINDOW_W'(16);
    job_desc.height_rows = (ROW_W + 1)'(2);
    job_desc.target_tag = TAG_W'(8'h5a);
    job_desc.target_header_base[PLANE_LUMA] = BASE_W'(1);
    job_desc.target_header_base[PLANE_CHROMA] = BASE_W'(3);
    job_desc.target_data_base[PLANE_LUMA] = BASE_W'(2);
    job_desc.target_data_base[PLANE_CHROMA] = BASE_W'(4);
    job_desc.write_timeout = TIMEOUT_W'(WRITE_TIMEOUT);
  end

  bdn_write_engine #(
      .ENTRIES      (ENTRIES),
      .LINE_SLOTS   (LINE_SLOTS),
      .IDS          (IDS),
      .REUSE_PERIODS(REUSE_PERIODS)
  ) u_wre (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_abort          (job_abort),
      .job_abort_issue    (job_abort_issue),
      .cmp_wre_valid      (cmp_wre_valid),
      .cmp_wre_word       (cmp_wre_word),
      .wre_cmp_ready      (wre_cmp_ready),
      .wre_hdr_valid      (wre_hdr_valid),
      .wre_hdr_ack        (wre_hdr_ack),
      .hdr_wre_ready      (hdr_wre_ready),
      .hdr_wre_valid      (hdr_wre_valid),
      .hdr_wre_line       (hdr_wre_line),
      .wre_hdr_ready      (wre_hdr_ready),
      .wre_hdr_done_valid (wre_hdr_done_valid),
      .wre_hdr_done_ok    (wre_hdr_done_ok),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .wre_job_fault_valid(wre_job_fault_valid),
      .wre_job_fault      (wre_job_fault),
      .job_wre_fault_ready(job_wre_fault_ready),
      .wre_job_event      (wre_job_event),
      .wre_job_idle       (wre_job_idle)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // Handshakes
  logic aw_fire;
  logic b_fire;
  logic b_error;
  logic ack_fire;
  logic aw_watch;
  logic ack_watch_valid;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp[1];
  assign ack_fire = wre_hdr_valid && hdr_wre_ready;
  assign aw_watch = aw_fire && (m_axi_awaddr == WatchSlot);
  assign ack_watch_valid = ack_fire && (wre_hdr_ack.pos == '0) &&
      (wre_hdr_ack.header.mode != MODE_INVALID);

  // Writes owed per ID as DRAM sees them. Past Many the count stays, and the
  // write it hides can then never be matched in the harness.
  logic [IDS-1:0][COUNT_W-1:0] owed_q;
  logic [1:0] bid;
  logic [1:0] awid;

  assign bid  = m_axi_bid[1:0];
  assign awid = m_axi_awid[1:0];

  // DRAM may answer a write until the engine lets its ID expire, which must
  // be at least REUSE_PERIODS write timeouts after the ID's last AW. The
  // writes still owed then are never answered.
  logic [IDS-1:0] expire;
  logic [IDS-1:0][AGE_W-1:0] age_q;

  always_comb begin
    for (int id = 0; id < IDS; id++) expire[id] = u_wre.u_id_pool.id_expired[id];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
      age_q  <= {IDS{AGE_W'(AGE_LIMIT)}};
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (expire[id]) begin
          owed_q[id] <= COUNT_W'(aw_fire && awid == 2'(id));
        end else if (owed_q[id] != Many) begin
          owed_q[id] <= owed_q[id] + COUNT_W'(aw_fire && awid == 2'(id))
              - COUNT_W'(b_fire && bid == 2'(id));
        end
        if (aw_fire && awid == 2'(id)) age_q[id] <= AGE_W'(1);
        else if (32'(age_q[id]) < AGE_LIMIT) age_q[id] <= age_q[id] + 1'b1;
      end
    end
  end

  // The last data write of the watched tile: its ID, the writes owed ahead of
  // it on that ID, and whether its answer is still owed, an unused OKAY, or
  // neither. AXI answers an ID's writes in order, so the answer is the
  // response that comes when nothing is owed ahead.
  typedef enum logic [1:0] {
    LAST_NONE,
    LAST_OWED,
    LAST_OKAY
  } last_state_e;

  last_state_e last_state_q;
  logic [1:0] last_id_q;
  logic [COUNT_W-1:0] last_ahead_q;
  logic [COUNT_W-1:0] ahead_at_issue;

  always_comb begin
    ahead_at_issue = owed_q[awid];
    if (b_fire && bid == awid && owed_q[awid] != Many) ahead_at_issue = owed_q[awid] - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_state_q <= LAST_NONE;
      last_id_q    <= '0;
      last_ahead_q <= '0;
    end else begin
      if (b_fire && bid == last_id_q && last_state_q == LAST_OWED) begin
        if (last_ahead_q == '0) last_state_q <= b_error ? LAST_NONE : LAST_OKAY;
        else if (last_ahead_q != Many) last_ahead_q <= last_ahead_q - 1'b1;
      end
      if (expire[last_id_q] && last_state_q == LAST_OWED) last_state_q <= LAST_NONE;
      if (ack_watch_valid) last_state_q <= LAST_NONE;
      if (aw_watch) begin
        last_state_q <= LAST_OWED;
        last_id_q    <= awid;
        last_ahead_q <= ahead_at_issue;
      end
    end
  end

  // Environment. DRAM answers only writes it has taken, each at most once
  // and before their ID expires, and may drop any answer. Header lines stay
  // in the header buffers.
  always_comb begin
    assume (cmp_wre_word.pos.plane == PLANE_LUMA);
    assume (cmp_wre_word.pos.row == '0);
    assume (cmp_wre_word.pos.col == COL_W'(record_tile));
    assume (hdr_wre_line.addr[DRAM_ADDR_W-1:12] == (DRAM_ADDR_W - 12)'(1));
    if (job_abort) assume (job_abort_issue);
    if (m_axi_bvalid) begin
      assume (32'(m_axi_bid) < IDS);
      assume (!expire[bid]);
      assume (owed_q[bid] != '0);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // A valid header of the watched tile goes out only after an OKAY of its
      // last data write, once
      if (ack_watch_valid) assert (last_state_q == LAST_OKAY);
      // IDs stay in the pool
      if (m_axi_awvalid) assert (32'(m_axi_awid) < IDS);
      // An ID expires no earlier than the contract allows
      for (int id = 0; id < IDS; id++) begin
        if (expire[id] && u_wre.u_id_pool.id_owed_q[id] != '0) begin
          assert (32'(age_q[id]) >= REUSE_PERIODS * WRITE_TIMEOUT);
        end
      end
      // No retry enters the AW stage in a cycle of the abort
      if (job_abort_issue) assert (!(u_wre.aw_load && u_wre.track_retry[u_wre.pick_index_q]));
    end
  end

  // Strengthening invariants for induction. They tie the harness's view of
  // DRAM to the engine's ID counts, trackers and issue stages.
  localparam int unsigned WRITES = ENTRIES + LINE_SLOTS;
  localparam int unsigned WRITE_W = $clog2(WRITES);
  localparam logic [2:0] TrackHeld = 3'd1;
  localparam logic [2:0] TrackRequest = 3'd2;
  localparam logic [2:0] TrackIssued = 3'd3;
  localparam logic [2:0] TrackBusy = 3'd4;
  localparam logic [2:0] TrackRetry = 3'd5;
  localparam logic [2:0] TrackOutcome = 3'd6;

  logic [WRITES-1:0][2:0] track_state;
  logic [WRITES-1:0][DRAM_ID_W-1:0] track_id;
  logic [WRITES-1:0] track_shared;
  logic [WRITES-1:0] track_ok;
  logic [WRITES-1:0] track_watch;
  logic [WRITES-1:0] track_active;
  logic [WRITES-1:0][TIMEOUT_W-1:0] track_timer;
  logic [WRITES-1:0] track_run;
  logic [WRITES-1:0] track_retry;
  logic [IDS-1:0][1:0] stage_count;

  for (genvar write = 0; write < WRITES; write++) begin : g_view
    assign track_state[write] = u_wre.g_tracker[write].u_tracker.state_q;
    assign track_id[write] = u_wre.g_tracker[write].u_tracker.attempt_id_q[
        u_wre.g_tracker[write].u_tracker.attempt_q];
    assign track_shared[write] = u_wre.g_tracker[write].u_tracker.id_shared_q;
    assign track_timer[write] = u_wre.g_tracker[write].u_tracker.timer_q;
    assign track_run[write] = u_wre.g_tracker[write].u_tracker.timer_run_q;
    assign track_ok[write] = u_wre.g_tracker[write].u_tracker.outcome_ok_q;
    assign track_retry[write] = u_wre.g_tracker[write].u_tracker.attempt_q;
    if (write < ENTRIES) begin : g_entry
      assign track_watch[write] = (u_wre.entry_pos_q[write] == '0);
    end else begin : g_line
      assign track_watch[write] = 1'b0;
    end
    assign track_active[write] = track_watch[write] && (track_state[write] inside
        {TrackRequest, TrackIssued, TrackBusy, TrackRetry, TrackOutcome});
  end

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      stage_count[id] = 2'(u_wre.pick_valid_q && u_wre.pick_id_q == DRAM_ID_W'(id)) +
          2'(u_wre.aw_valid_q && u_wre.aw_id_q == DRAM_ID_W'(id));
    end
  end

  always_comb begin
    if (rst_n) begin
      // Counts: the engine's is DRAM's plus the writes in the issue stages
      for (int id = 0; id < IDS; id++) begin
        assert (u_wre.u_id_pool.id_owed_q[id] == 2'd3 ||
                (COUNT_W + 1)'(u_wre.u_id_pool.id_owed_q[id]) ==
                    (COUNT_W + 1)'(owed_q[id]) + (COUNT_W + 1)'(stage_count[id]));
      end
      assert (u_wre.u_id_pool.free_id_q < DRAM_ID_W'(IDS));

      // Expiry: the shared period timer, each ID's age in periods against the
      // cycles since its last AW, and busy attempts that never see an expiry
      assert (32'(u_wre.u_id_pool.period_q) <= WRITE_TIMEOUT);
      assert (32'(u_wre.u_id_pool.period_length_q) <= WRITE_TIMEOUT);
      for (int id = 0; id < IDS; id++) begin
        assert (32'(u_wre.u_id_pool.id_age_q[id]) <= REUSE_PERIODS + 1);
        if (!u_wre.u_id_pool.id_staged[id] && u_wre.u_id_pool.id_age_q[id] != '0) begin
          assert (32'(age_q[id]) >= AGE_LIMIT ||
                  32'(age_q[id]) + 32'(u_wre.u_id_pool.period_q) >=
                      32'(u_wre.u_id_pool.id_age_q[id]) * (WRITE_TIMEOUT + 1) + 1);
        end
      end
      for (int write = 0; write < WRITES; write++) begin
        if (track_state[write] == TrackBusy && !track_shared[write]) begin
          assert (track_run[write]);
          assert (32'(track_timer[write]) <= WRITE_TIMEOUT);
          assert (u_wre.u_id_pool.id_age_q[track_id[write][1:0]] <= 1);
          if (u_wre.u_id_pool.id_age_q[track_id[write][1:0]] == 1) begin
            assert (track_timer[write] < u_wre.u_id_pool.period_q);
          end
        end
      end
      assert (u_wre.u_id_pool.spare_id_q < DRAM_ID_W'(IDS));
      assert (32'(last_id_q) < IDS);
      if (last_state_q == LAST_OWED && last_ahead_q == Many) begin
        assert (u_wre.u_id_pool.id_owed_q[last_id_q] == 2'd3);
      end

      // Issue stages hold issued trackers, with their IDs
      if (u_wre.pick_valid_q) begin
        assert (track_state[u_wre.pick_index_q] == TrackIssued);
        assert (track_id[u_wre.pick_index_q] == u_wre.pick_id_q);
        assert (u_wre.pick_id_q < DRAM_ID_W'(IDS));
      end
      if (u_wre.aw_valid_q) begin
        assert (track_state[u_wre.aw_index_q] == TrackIssued);
        assert (track_id[u_wre.aw_index_q] == u_wre.aw_id_q);
        assert (u_wre.aw_id_q < DRAM_ID_W'(IDS));
        if (u_wre.aw_index_q < ENTRIES) begin
          assert (u_wre.aw_addr_q == (track_watch[u_wre.aw_index_q] ? WatchSlot :
                                      WatchSlot + DRAM_ADDR_W'('h100)));
        end else begin
          assert (u_wre.aw_addr_q[DRAM_ADDR_W-1:12] == (DRAM_ADDR_W - 12)'(1));
        end
      end
      if (u_wre.pick_valid_q && u_wre.aw_valid_q) assert (u_wre.pick_index_q != u_wre.aw_index_q);
      for (int write = 0; write < WRITES; write++) begin
        if (track_state[write] == TrackBusy) assert (track_id[write] < DRAM_ID_W'(IDS));
        if (track_state[write] == TrackIssued) begin
          assert ((u_wre.pick_valid_q && u_wre.pick_index_q == WRITE_W'(write)) ||
                  (u_wre.aw_valid_q && u_wre.aw_index_q == WRITE_W'(write)));
        end
        // An unshared attempt has no later write on its ID in the stages
        if (track_state[write] inside {TrackIssued, TrackBusy} && !track_shared[write] &&
            !(u_wre.pick_valid_q && u_wre.pick_index_q == WRITE_W'(write))) begin
          if (u_wre.pick_valid_q) assert (u_wre.pick_id_q != track_id[write]);
          if (track_state[write] == TrackBusy && u_wre.aw_valid_q) begin
            assert (u_wre.aw_id_q != track_id[write]);
          end
        end
      end
      for (int slot = 0; slot < LINE_SLOTS; slot++) begin
        if (track_state[ENTRIES+slot] != '0) begin
          assert (u_wre.line_q[slot].addr[DRAM_ADDR_W-1:12] == (DRAM_ADDR_W - 12)'(1));
        end
      end

      // Entries hold tiles 0 and 1 only, and one entry of the watched tile
      // at a time is past its wait
      for (int entry = 0; entry < ENTRIES; entry++) begin
        assert (u_wre.entry_pos_q[entry][$bits(tile_pos_t)-1:1] == '0);
        for (int other = 0; other < ENTRIES; other++) begin
          if (u_wre.entry_wait_q[entry][other]) begin
            assert (other != entry);
            assert (track_state[other] != '0);
            assert (track_state[entry] == TrackHeld);
            assert (u_wre.entry_pos_q[entry] == u_wre.entry_pos_q[other]);
          end
          if (other != entry && track_state[entry] != '0 && track_state[other] != '0 &&
              u_wre.entry_pos_q[entry] == u_wre.entry_pos_q[other]) begin
            assert (u_wre.entry_wait_q[entry][other] || u_wre.entry_wait_q[other][entry]);
          end
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_wre.entry_complete_q[entry]) assert (track_state[entry] == TrackHeld);
      end
      if (u_wre.ack_valid_q) assert (u_wre.ack_q.pos[$bits(tile_pos_t)-1:1] == '0);
      if (u_wre.fill_active_q) begin
        assert (track_state[u_wre.fill_entry_q] == TrackHeld);
        assert (!u_wre.entry_complete_q[u_wre.fill_entry_q]);
      end

      // The watched tile's attempt, outcome and acknowledgement against the
      // last data write that DRAM has seen
      for (int entry = 0; entry < ENTRIES; entry++) begin
        // A count of three never takes a response as single
        if (track_active[entry] && track_state[entry] == TrackBusy && !track_shared[entry] &&
            u_wre.u_id_pool.id_owed_q[2'(track_id[entry])] != 2'd3) begin
          assert (last_state_q == LAST_OWED);
          assert (DRAM_ID_W'(last_id_q) == track_id[entry]);
          assert (owed_q[last_id_q] == last_ahead_q + 1'b1);
        end
        if (track_active[entry] && track_state[entry] == TrackOutcome && track_ok[entry] &&
            u_wre.entry_header_q[entry].mode != MODE_INVALID) begin
          assert (last_state_q == LAST_OKAY);
        end
        if (u_wre.ack_valid_q && u_wre.ack_q.pos == '0) assert (!track_active[entry]);
      end
      if (u_wre.ack_valid_q && u_wre.ack_q.pos == '0 && u_wre.ack_q.header.mode != MODE_INVALID) begin
        assert (last_state_q == LAST_OKAY);
      end
    end
  end

  // IDs that have expired with writes still owed
  logic [IDS-1:0] reclaimed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reclaimed_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (expire[id] && u_wre.u_id_pool.id_owed_q[id] != '0) reclaimed_q[id] <= 1'b1;
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (ack_watch_valid);
      cover (expire[0] && u_wre.u_id_pool.id_owed_q[0] != '0);
      cover (aw_watch && reclaimed_q[awid]);
      cover (aw_watch && ahead_at_issue != '0);
      cover (ack_watch_valid && last_id_q == 2'(IDS - 1));
      // Retries stopped by the abort, waiting for a grant and in the pick stage
      cover (job_abort && track_state[0] == TrackRequest && track_retry[0]);
      cover (job_abort && track_state[ENTRIES] == TrackRequest && track_retry[ENTRIES]);
      cover (u_wre.pick_cancel);
    end
  end

endmodule
