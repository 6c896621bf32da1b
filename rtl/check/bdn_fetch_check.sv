// Bound assertions of the fetch engine

module bdn_fetch_check
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
#(
    parameter int unsigned REFS_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic job_abort,
    input logic job_abort_issue,

    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic [  DRAM_ID_W-1:0] m_axi_arid,
    input logic [DRAM_ADDR_W-1:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready,

    input logic                              apt_fch_valid,
    input tile_pos_t                         apt_fch_pos,
    input logic                              fch_apt_ready,
    input logic                              fch_apt_route_valid,
    input logic          [DECOMPRESSORS-1:0] fch_dcp_valid,
    input dispatch_t     [DECOMPRESSORS-1:0] fch_dcp_dispatch,
    input logic          [DECOMPRESSORS-1:0] dcp_fch_ready,
    input logic          [DECOMPRESSORS-1:0] dcp_fch_mark_valid,
    input logic                              fch_rng_fill_valid,
    input fill_word_t                        fch_rng_fill_word,
    input logic                              rng_fch_fill_ready,
    input logic                              rng_fch_fill_written,
    input logic                              fch_rng_load_valid,
    input load_request_t                     fch_rng_load_request,
    input logic                              rng_fch_load_ready,
    input logic                              fch_rng_free_valid,
    input logic                              rng_fch_free_ready,
    input logic                              fch_job_fault_valid,
    input fault_record_t                     fch_job_fault,
    input logic                              job_fch_fault_ready,
    input logic                              fch_job_idle,

    // Tracker internals
    input logic                 tracker_request_fire,
    input logic [TRACKER_W-1:0] tracker_allocated,
    input logic [ TRACKERS-1:0] tracker_busy,
    input logic [ TRACKERS-1:0] tracker_quarantine,
    input logic                 tracker_beat_end,
    input logic [TRACKER_W-1:0] tracker_beat_id,
    input logic                 tracker_timeout_end,
    input logic [TRACKER_W-1:0] tracker_timeout_id,
    input logic [DRAM_ID_W-1:0] m_axi_rid,
    input logic                 m_axi_rlast,
    input logic [TIMEOUT_W-1:0] read_timeout,
    input logic [ TRACKERS-1:0] tracker_expire,
    input logic                 tracker_event_load,
    input logic                 tracker_timeout_take,
    input logic                 tracker_event_fire,
    input logic                 tracker_event_last,
    input logic                 tracker_skid_pop,
    input logic                 tracker_take,

    // Miss buffer internals
    input logic       [             2:0]             miss_release_valid,
    input logic       [             2:0][MISS_W-1:0] miss_release_entry,
    input logic       [MISS_ENTRIES-1:0][REFS_W-1:0] miss_refs,
    input logic                                      miss_allocate,
    input logic       [      MISS_W-1:0]             miss_alloc_entry,
    input logic                                      miss_read_fire,
    input read_kind_e                                miss_read_kind,
    input logic       [      MISS_W-1:0]             miss_line_entry,
    input tile_pos_t                                 miss_line_pos,
    input read_kind_e                                tracker_event_kind,
    input logic       [      MISS_W-1:0]             tracker_event_entry,

    // Fill ends and the index write register
    input logic               fill_end,
    input tile_pos_t          fill_end_pos,
    input logic               fill_end_carried,
    input logic         [3:0] fill_end_valid,
    input logic         [1:0] fill_end_tail,
    input logic         [1:0] fill_end_head,
    input logic               fill_end_leave,
    input logic         [2:0] fill_written_count,
    input logic               index_wr_valid,
    input tile_pos_t          index_wr_pos,
    input entry_state_e       index_wr_state,
    input logic               index_wr_walk,
    input logic               index_wr_fill,
    input logic               mark_taken,
    input tile_pos_t          mark_pos,
    input logic               verify_mark_taken,
    input tile_pos_t          verify_mark_pos,
    input logic               held_full,

    // Queues that have no back pressure
    input logic [DECOMPRESSORS-1:0][1:0] mark_count,
    input logic [              1:0]      prefetch_push,
    input logic [              1:0][2:0] prefetch_count,

    // Retire markers
    input logic          [        QUEUE_W:0]                         queue_count,
    input logic          [              1:0]                         marker_valid,
    input logic          [              1:0][        QUEUE_W:0]      marker_ahead,
    input retire_stage_e [              1:0]                         marker_stage,
    input logic          [              1:0][DECOMPRESSORS-1:0][2:0] marker_loads,
    input logic          [DECOMPRESSORS-1:0][              2:0]      owed_count,

    // Prefetch against the windows
    input logic [      1:0][   ROW_W-1:0] rng_fch_window_first,
    input logic [      1:0][   ROW_W-1:0] rng_fch_tail_row,
    input logic [      1:0][WINDOW_W-1:0] window_rows,
    input logic                           walk_fire,
    input logic                           walk_plane,
    input logic [ROW_W-1:0]               walk_row,
    input logic                           header_fire,
    input logic                           header_plane,
    input logic [  ROW_W:0]               header_row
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

  // Handshakes hold
  ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  fill_hold :
  assert property (fch_rng_fill_valid && !rng_fch_fill_ready |=> fch_rng_fill_valid && $stable(
      fch_rng_fill_word
  ));
  load_hold :
  assert property (fch_rng_load_valid && !rng_fch_load_ready |=> fch_rng_load_valid && $stable(
      fch_rng_load_request
  ));
  free_hold :
  assert property (fch_rng_free_valid && !rng_fch_free_ready |=> fch_rng_free_valid);
  fault_hold :
  assert property (fch_job_fault_valid && !job_fch_fault_ready |=> fch_job_fault_valid && $stable(
      fch_job_fault
  ));

  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_dispatch
    dispatch_hold :
    assert property (fch_dcp_valid[d] && !dcp_fch_ready[d] |=> fch_dcp_valid[d] && $stable(
        fch_dcp_dispatch[d]
    ));
    mark_room :
    assert property (dcp_fch_mark_valid[d] |-> mark_count[d] != 2'd2);
  end

  // Fill ends. The queue never overflows, its written pulses all belong to
  // fill ends that carried a word into the ring, and a job starts with the
  // queue and the index write register empty. A pulse can come while a
  // timeout is at the head, so the count of pulses taken ahead is bounded by
  // the carried fill ends still in the queue, not by those still without a
  // pulse.
  logic [2:0] carried_open_q;
  logic [2:0] carried_pending_q;
  logic [2:0] carried_queued;
  logic carried_left;
  logic signed [3:0] written_ahead_q;
  logic fill_carried_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) carried_open_q <= '0;
    else begin
      carried_open_q <= carried_open_q + 3'(fill_end && fill_end_carried)
          - 3'(rng_fch_fill_written);
    end
  end

  // A full queue takes a new end into the slot its head leaves in that cycle
  fill_end_room :
  assert property (fill_end |-> !fill_end_valid[fill_end_tail]
      || (fill_end_leave && fill_end_head == fill_end_tail));
  fill_written_owned :
  assert property (rng_fch_fill_written |-> carried_open_q != '0);
  fill_word_taken_once :
  assert property (fch_rng_fill_valid && rng_fch_fill_ready |-> tracker_event_fire);
  fill_written_counted :
  assert property (fill_written_count <= carried_queued);

  // The n-th carried fill end reaches the index write register only after
  // the n-th written pulse
  fill_end_after_written :
  assert property (written_ahead_q > 0 || (written_ahead_q == 0 && !carried_left));

  fill_end_empty_at_start :
  assert property (job_start |-> (fill_end_valid == '0) && !(index_wr_valid && index_wr_fill)
      && (fill_written_count == '0));
  fill_end_empty_at_idle :
  assert property (fch_job_idle |-> (fill_end_valid == '0) && (fill_written_count == '0));

  // Fill ends are written to the index in the order the tracker ended the
  // fills. No fault mark or verify mark of a tile is taken from the cycle its
  // fill ends until that write, because the fill end would overwrite it.
  tile_pos_t fill_pending_q[$];
  logic fill_write_order_q;
  logic mark_overtaken_q;

  // Carried fill ends in the queue or the index write register, and in the
  // queue alone
  always_comb begin
    carried_left = index_wr_valid && index_wr_fill && (fill_carried_q.size() != 0)
        && fill_carried_q[0];
  end
  assign carried_queued = carried_pending_q - 3'(carried_left);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pending_q.delete();
      fill_carried_q.delete();
      carried_pending_q  <= '0;
      written_ahead_q    <= '0;
      fill_write_order_q <= 1'b0;
      mark_overtaken_q   <= 1'b0;
    end else begin
      fill_write_order_q <= 1'b0;
      mark_overtaken_q <= 1'b0;
      carried_pending_q <= carried_queued + 3'(fill_end && fill_end_carried);
      written_ahead_q <= written_ahead_q + 4'(rng_fch_fill_written) - 4'(carried_left);
      if (index_wr_valid && index_wr_fill) begin
        if (fill_pending_q.size() == 0 || fill_pending_q[0] != index_wr_pos) begin
          fill_write_order_q <= 1'b1;
        end
        if (fill_pending_q.size() != 0) void'(fill_pending_q.pop_front());
        if (fill_carried_q.size() != 0) void'(fill_carried_q.pop_front());
      end
      foreach (fill_pending_q[i]) begin
        if ((mark_taken && fill_pending_q[i] == mark_pos)
            || (verify_mark_taken && fill_pending_q[i] == verify_mark_pos)) begin
          mark_overtaken_q <= 1'b1;
        end
      end
      if (fill_end && ((mark_taken && fill_end_pos == mark_pos)
          || (verify_mark_taken && fill_end_pos == verify_mark_pos))) begin
        mark_overtaken_q <= 1'b1;
      end
      if (fill_end) fill_pending_q.push_back(fill_end_pos);
      if (fill_end) fill_carried_q.push_back(fill_end_carried);
    end
  end

  fill_write_in_order :
  assert property (!fill_write_order_q);
  mark_after_fill_end :
  assert property (!mark_overtaken_q);

  // A mark stands for the rest of the job. A tile marked on the index write
  // port stays marked until its next walk write, so a fill end of the tile,
  // also one that was in flight at the mark, writes it faulted. A verify mark
  // of a tile that the walk has not written yet, whose row is not below the
  // tail row, stands as well. The walk then writes the tile faulted or in
  // flight and the tile stays marked. Such a mark may only be dropped when it
  // is taken while the prefetcher's held marks are all in use, or once the
  // tile's row is below the tail row, which the walk never writes again.
  tile_pos_t marked_q[$];
  tile_pos_t ahead_q[$];
  logic [1:0] walked_valid_q;
  tile_pos_t [1:0] walked_q;
  logic mark_cleared_q;
  logic ahead_cleared_q;
  logic ahead_walked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q.delete();
      ahead_q.delete();
      walked_valid_q  <= '0;
      mark_cleared_q  <= 1'b0;
      ahead_cleared_q <= 1'b0;
      ahead_walked_q  <= 1'b0;
    end else begin
      mark_cleared_q  <= 1'b0;
      ahead_cleared_q <= 1'b0;
      ahead_walked_q  <= 1'b0;
      if (job_start) begin
        marked_q.delete();
        ahead_q.delete();
        walked_valid_q <= '0;
      end else begin
        logic [1:0] walked_valid;
        tile_pos_t [1:0] walked;
        logic ahead;
        walked_valid = walked_valid_q;
        walked = walked_q;

        // Index writes
        if (index_wr_valid) begin
          int found;
          int held;
          found = -1;
          held  = -1;
          foreach (marked_q[i]) if (marked_q[i] == index_wr_pos) found = i;
          foreach (ahead_q[i]) if (ahead_q[i] == index_wr_pos) held = i;
          if (index_wr_fill && found >= 0 && index_wr_state != ENTRY_FAULTED) begin
            mark_cleared_q <= 1'b1;
          end
          if (index_wr_walk) begin
            walked_valid[index_wr_pos.plane] = 1'b1;
            walked[index_wr_pos.plane] = index_wr_pos;
            if (held >= 0) begin
              ahead_walked_q <= 1'b1;
              if (index_wr_state != ENTRY_FAULTED && index_wr_state != ENTRY_INFLIGHT) begin
                ahead_cleared_q <= 1'b1;
              end
              ahead_q.delete(held);
              if (found < 0) marked_q.push_back(index_wr_pos);
            end else if (found >= 0) begin
              marked_q.delete(found);
            end
          end
          if (!index_wr_walk && !index_wr_fill && found < 0) marked_q.push_back(index_wr_pos);
        end

        // Verify marks ahead of the walk
        for (int i = ahead_q.size() - 1; i >= 0; i--) begin
          if (ahead_q[i].row < rng_fch_tail_row[ahead_q[i].plane]) ahead_q.delete(i);
        end
        ahead = verify_mark_taken && !held_full
            && verify_mark_pos.row >= rng_fch_tail_row[verify_mark_pos.plane]
            && (!walked_valid[verify_mark_pos.plane]
                || {verify_mark_pos.row, verify_mark_pos.col}
                > {walked[verify_mark_pos.plane].row, walked[verify_mark_pos.plane].col});
        foreach (ahead_q[i]) if (ahead_q[i] == verify_mark_pos) ahead = 1'b0;
        if (ahead) ahead_q.push_back(verify_mark_pos);
        walked_valid_q <= walked_valid;
        walked_q <= walked;
      end
    end
  end

  mark_kept_by_fill_end :
  assert property (!mark_cleared_q);
  mark_held_by_walk :
  assert property (!ahead_cleared_q);

  // A walk write of a tile whose verify mark came first
  c_mark_held_walk :
  cover property (ahead_walked_q);

  // Each plane's lookup results fit in its own queue, whatever the other
  // plane's region holds
  for (genvar p = 0; p < 2; p++) begin : g_prefetch
    prefetch_room :
    assert property (prefetch_push[p] |-> prefetch_count[p] != 3'd4);
  end

  one_dispatch :
  assert property ($onehot0(fch_dcp_valid));
  route_at_handshake :
  assert property (fch_apt_route_valid == ((fch_dcp_valid & dcp_fch_ready) != '0));

  // Quiet in reset
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n && reset_held_q |-> !m_axi_arvalid && !m_axi_rready && !fch_apt_ready
      && (fch_dcp_valid == '0) && !fch_rng_fill_valid && !fch_rng_load_valid
      && !fch_rng_free_valid && !fch_job_fault_valid);

  // Burst lengths: a header row, a header beat or a record
  ar_length :
  assert property (m_axi_arvalid |-> m_axi_arlen == 8'd7 || m_axi_arlen == 8'd0
      || (m_axi_arlen[0] && m_axi_arlen <= 8'd11));

  // Trackers: allocated only when free, each read ends exactly once
  logic [TRACKERS-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (tracker_beat_end) open_q[tracker_beat_id] <= 1'b0;
      if (tracker_timeout_end) open_q[tracker_timeout_id] <= 1'b0;
      if (tracker_request_fire) open_q[tracker_allocated] <= 1'b1;
    end
  end

  tracker_free_on_issue :
  assert property (tracker_request_fire |-> !tracker_busy[tracker_allocated]
      && !tracker_quarantine[tracker_allocated] && !open_q[tracker_allocated]);
  tracker_end_once :
  assert property (tracker_beat_end |-> open_q[tracker_beat_id]);
  tracker_timeout_once :
  assert property (tracker_timeout_end |-> open_q[tracker_timeout_id]);
  tracker_single_end :
  assert property (!(tracker_beat_end && tracker_timeout_end
      && tracker_beat_id == tracker_timeout_id));
  tracker_open_busy :
  assert property (open_q == tracker_busy);

  // No read is taken from any source from the CTRL.abort write on
  no_read_in_abort :
  assert property (tracker_request_fire |-> !job_abort && !job_abort_issue);

  // Miss entries are never released more often than they were shared
  for (genvar e = 0; e < MISS_ENTRIES; e++) begin : g_miss
    logic [1:0] releases;
    always_comb begin
      releases = '0;
      for (int r = 0; r < 3; r++) begin
        if (miss_release_valid[r] && miss_release_entry[r] == MISS_W'(e))
          releases = releases + 1'b1;
      end
    end
    miss_release_counted :
    assert property (REFS_W'(releases) <= miss_refs[e]);
  end

  // A miss entry reads its header line at most once per allocation, and a
  // line is never read for one entry while another entry's read of it is out
  logic [MISS_ENTRIES-1:0] line_read_q;
  logic [MISS_ENTRIES-1:0] line_out_q;
  logic line_end;
  logic miss_line_read;

  assign miss_line_read = miss_read_fire && miss_read_kind == READ_MISS_HEADER;
  assign line_end = tracker_event_fire && tracker_event_last
      && tracker_event_kind == READ_MISS_HEADER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_read_q <= '0;
      line_out_q  <= '0;
    end else if (job_start) begin
      line_read_q <= '0;
      line_out_q  <= '0;
    end else begin
      if (miss_allocate) line_read_q[miss_alloc_entry] <= 1'b0;
      if (line_end) line_out_q[tracker_event_entry] <= 1'b0;
      if (miss_line_read) begin
        line_read_q[miss_line_entry] <= 1'b1;
        line_out_q[miss_line_entry]  <= 1'b1;
      end
    end
  end

  miss_line_once :
  assert property (miss_line_read |-> !line_read_q[miss_line_entry]);

  tile_pos_t line_pos_q[MISS_ENTRIES];

  always_ff @(posedge clk) begin
    if (miss_line_read) line_pos_q[miss_line_entry] <= miss_line_pos;
  end

  for (genvar e = 0; e < MISS_ENTRIES; e++) begin : g_miss_line
    miss_line_single :
    assert property (miss_line_read && line_out_q[e] |->
        {line_pos_q[e].plane, line_pos_q[e].row, line_pos_q[e].col[5:3]}
        != {miss_line_pos.plane, miss_line_pos.row, miss_line_pos.col[5:3]});
  end

  // Dispatch order follows request order
  tile_pos_t order_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      for (int d = 0; d < DECOMPRESSORS; d++) begin
        if (fch_dcp_valid[d] && dcp_fch_ready[d]) begin
          dispatch_order : assert (order_q.size() != 0 && order_q[0] == fch_dcp_dispatch[d].pos);
          if (order_q.size() != 0) void'(order_q.pop_front());
        end
      end
      if (apt_fch_valid && fch_apt_ready) order_q.push_back(apt_fch_pos);
    end
  end

  idle_empty :
  assert property (fch_job_idle |-> order_q.size() == 0);

  // A marker only counts requests still queued and loads still owed
  for (genvar p = 0; p < 2; p++) begin : g_marker
    marker_ahead_queued :
    assert property (marker_valid[p] |-> marker_ahead[p] <= queue_count);
    for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_loads
      marker_loads_owed :
      assert property (marker_valid[p] && marker_stage[p] == RETIRE_LOADS
          |-> marker_loads[p][d] <= owed_count[d]);
    end
  end

  // Prefetch stays inside the window, also right after the window skips
  // forward, and no header row is read behind the window start
  logic [ROW_W:0] walk_first;

  assign walk_first = {1'b0, rng_fch_window_first[walk_plane]};

  walk_inside_window :
  assert property (walk_fire |-> ({1'b0, walk_row} >= walk_first)
      && ({1'b0, walk_row} < walk_first + (ROW_W + 1)'(window_rows[walk_plane])));
  header_inside_window :
  assert property (header_fire |-> header_row >= {1'b0, rng_fch_window_first[header_plane]});

  wire unused_ok = m_axi_rvalid ^ m_axi_rready;

  // Read ends, read by read. Every allocation starts a new read number on
  // its tracker, and a response burst belongs to the latest read accepted
  // with its ID when the burst's first beat arrives. The response skid is
  // shadowed with the owner of each beat.
  int read_number_q[TRACKERS];
  int issued_number_q[TRACKERS];
  int ended_number_q[TRACKERS];
  int latest_number_q[2*TRACKERS];
  int burst_number_q[2*TRACKERS];
  logic [2*TRACKERS-1:0] response_burst_q;
  int response_owner_q[$];
  int take_owner_q;
  int event_number_q;
  logic [TRACKER_W-1:0] event_tracker_q;
  logic [TRACKERS-1:0] waiting_q;
  logic [TRACKERS-1:0][TIMEOUT_W-1:0] running_q;
  logic [TRACKERS-1:0][TIMEOUT_W-1:0] running_limit_q;
  logic response_fire;
  int response_owner;
  logic event_load;
  logic [TRACKER_W-1:0] event_source;
  logic [TRACKER_W-1:0] address_tracker;

  assign response_fire = m_axi_rvalid && m_axi_rready;
  assign response_owner = response_burst_q[m_axi_rid] ? burst_number_q[m_axi_rid]
      : latest_number_q[m_axi_rid];
  assign address_tracker = m_axi_arid[DRAM_ID_W-1:1];
  assign event_load = tracker_event_load && (tracker_timeout_take || tracker_take);
  assign event_source = tracker_timeout_take ? tracker_timeout_id : tracker_beat_id;

  // The skid shadow is a queue, so its head is registered once the cycle's
  // pop and push are done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_owner_q.delete();
      take_owner_q <= -1;
    end else begin
      if (tracker_skid_pop && response_owner_q.size() != 0) void'(response_owner_q.pop_front());
      if (response_fire) response_owner_q.push_back(response_owner);
      take_owner_q <= (response_owner_q.size() != 0) ? response_owner_q[0] : -1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_number_q <= '{default: 0};
      issued_number_q <= '{default: 0};
      ended_number_q <= '{default: 0};
      latest_number_q <= '{default: 0};
      burst_number_q <= '{default: 0};
      response_burst_q <= '0;
      event_number_q <= 0;
      event_tracker_q <= '0;
      waiting_q <= '0;
      running_q <= '0;
      running_limit_q <= '0;
    end else begin
      if (tracker_event_fire && tracker_event_last) begin
        ended_number_q[event_tracker_q] <= event_number_q;
      end
      if (event_load) begin
        event_tracker_q <= event_source;
        event_number_q  <= read_number_q[event_source];
      end
      if (response_fire) begin
        response_burst_q[m_axi_rid] <= !m_axi_rlast;
        if (!response_burst_q[m_axi_rid]) begin
          burst_number_q[m_axi_rid] <= latest_number_q[m_axi_rid];
        end
      end
      for (int t = 0; t < TRACKERS; t++) begin
        if (waiting_q[t] && m_axi_rready) running_q[t] <= running_q[t] + 1'b1;
        if (tracker_expire[t]) waiting_q[t] <= 1'b0;
      end
      if (response_fire && m_axi_rlast
          && response_owner == issued_number_q[m_axi_rid[DRAM_ID_W-1:1]]) begin
        waiting_q[m_axi_rid[DRAM_ID_W-1:1]] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        issued_number_q[address_tracker] <= read_number_q[address_tracker];
        latest_number_q[m_axi_arid] <= read_number_q[address_tracker];
        waiting_q[address_tracker] <= 1'b1;
        running_q[address_tracker] <= '0;
        running_limit_q[address_tracker] <= read_timeout;
      end
      if (tracker_request_fire) begin
        read_number_q[tracker_allocated] <= read_number_q[tracker_allocated] + 1;
      end
    end
  end

  // Every event belongs to the oldest read of its tracker that has not
  // ended, and that read was issued
  read_event_issued :
  assert property (tracker_event_fire |-> event_number_q == ended_number_q[event_tracker_q] + 1
      && event_number_q <= issued_number_q[event_tracker_q]);
  read_load_issued :
  assert property (event_load |-> issued_number_q[event_source] == read_number_q[event_source]
      && ended_number_q[event_source] < read_number_q[event_source]);

  // Beats reach only the read whose response they are
  read_take_owner :
  assert property (tracker_take |-> take_owner_q == read_number_q[tracker_beat_id]
      && issued_number_q[tracker_beat_id] == read_number_q[tracker_beat_id]);

  // Read timeout as DRAM sees it. A read expires exactly when the first T
  // cycles with RREADY high after its AR have passed without its own last
  // beat at the port, and never earlier.
  for (genvar t = 0; t < TRACKERS; t++) begin : g_read_timeout
    read_expires :
    assert property (waiting_q[t] && running_q[t] == running_limit_q[t] |-> tracker_expire[t]);
    read_expires_not_early :
    assert property (tracker_expire[t] |-> waiting_q[t] && running_q[t] == running_limit_q[t]);
  end

endmodule

bind bdn_fetch bdn_fetch_check u_fetch_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .job_start           (job_start),
    .job_abort           (job_abort),
    .job_abort_issue     (job_abort_issue),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .apt_fch_valid       (apt_fch_valid),
    .apt_fch_pos         (apt_fch_pos),
    .fch_apt_ready       (fch_apt_ready),
    .fch_apt_route_valid (fch_apt_route_valid),
    .fch_dcp_valid       (fch_dcp_valid),
    .fch_dcp_dispatch    (fch_dcp_dispatch),
    .dcp_fch_ready       (dcp_fch_ready),
    .dcp_fch_mark_valid  (dcp_fch_mark_valid),
    .fch_rng_fill_valid  (fch_rng_fill_valid),
    .fch_rng_fill_word   (fch_rng_fill_word),
    .rng_fch_fill_ready  (rng_fch_fill_ready),
    .rng_fch_fill_written(rng_fch_fill_written),
    .fch_rng_load_valid  (fch_rng_load_valid),
    .fch_rng_load_request(fch_rng_load_request),
    .rng_fch_load_ready  (rng_fch_load_ready),
    .fch_rng_free_valid  (fch_rng_free_valid),
    .rng_fch_free_ready  (rng_fch_free_ready),
    .fch_job_fault_valid (fch_job_fault_valid),
    .fch_job_fault       (fch_job_fault),
    .job_fch_fault_ready (job_fch_fault_ready),
    .fch_job_idle        (fch_job_idle),
    .tracker_request_fire(u_tracker.request_fire),
    .tracker_allocated   (u_tracker.free_tracker),
    .tracker_busy        (u_tracker.busy_q),
    .tracker_quarantine  (u_tracker.quarantine_q),
    .tracker_beat_end    (u_tracker.r_take && u_tracker.r_last),
    .tracker_beat_id     (u_tracker.r_tracker),
    .tracker_timeout_end (u_tracker.timeout_end),
    .tracker_timeout_id  (u_tracker.timeout_tracker),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rlast         (m_axi_rlast),
    .read_timeout        (job_desc.read_timeout),
    .tracker_expire      (u_tracker.expire),
    .tracker_event_load  (u_tracker.event_load),
    .tracker_timeout_take(u_tracker.timeout_take),
    .tracker_event_fire  (u_tracker.tracker_event_fire),
    .tracker_event_last  (u_tracker.tracker_event.last),
    .tracker_skid_pop    (u_tracker.r_valid && u_tracker.r_ready),
    .tracker_take        (u_tracker.r_take),
    .miss_release_valid  (u_miss.miss_release_valid),
    .miss_release_entry  (u_miss.miss_release_entry),
    .miss_refs           (u_miss.refs_q),
    .miss_allocate       (u_miss.allocate),
    .miss_alloc_entry    (u_miss.alloc_entry),
    .miss_read_fire      (miss_tracker_valid && tracker_miss_ready),
    .miss_read_kind      (miss_tracker_request.kind),
    .miss_line_entry     (miss_tracker_request.entry),
    .miss_line_pos       (miss_tracker_request.pos),
    .tracker_event_kind  (tracker_event.kind),
    .tracker_event_entry (tracker_event.entry),
    .fill_end            (fill_end),
    .fill_end_pos        (tracker_event.pos),
    .fill_end_carried    (tracker_event.has_data),
    .fill_end_valid      (fill_end_valid_q),
    .fill_end_tail       (fill_end_tail_q),
    .fill_end_head       (fill_end_head_q),
    .fill_end_leave      (fill_end_ready),
    .fill_written_count  (fill_written_q),
    .index_wr_valid      (fch_rng_index_wr_valid),
    .index_wr_pos        (fch_rng_index_wr_pos),
    .index_wr_state      (fch_rng_index_wr_entry.state),
    .index_wr_walk       (fch_rng_index_wr_walk),
    .index_wr_fill       (index_write_fill_q),
    .mark_taken          (mark_pop != '0),
    .mark_pos            (mark_pos),
    .verify_mark_taken   (verify_mark_valid && verify_mark_ready),
    .verify_mark_pos     (verify_mark_pos),
    .held_full           (u_prefetch.held_valid_q == '1),
    .mark_count          (mark_count),
    .prefetch_push       (u_prefetch.item_push),
    .prefetch_count      (u_prefetch.item_count),
    .queue_count         (queue_count),
    .marker_valid        ({u_dispatch.active_q[1].valid, u_dispatch.active_q[0].valid}),
    .marker_ahead        ({u_dispatch.active_q[1].ahead, u_dispatch.active_q[0].ahead}),
    .marker_stage        (u_dispatch.stage_q),
    .marker_loads        (u_dispatch.loads_q),
    .owed_count          (u_dispatch.owed_count),
    .rng_fch_window_first(rng_fch_window_first),
    .rng_fch_tail_row    (rng_fch_tail_row),
    .window_rows         (job_desc.window_rows),
    .walk_fire           (u_prefetch.walk_fire),
    .walk_plane          (u_prefetch.prefetch_lookup_pos.plane),
    .walk_row            (u_prefetch.prefetch_lookup_pos.row),
    .header_fire         (u_prefetch.header_request && u_prefetch.tracker_prefetch_ready),
    .header_plane        (u_prefetch.header_plane),
    .header_row          (u_prefetch.header_next_q[u_prefetch.header_plane])
);
