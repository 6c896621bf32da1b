// Dispatch queue. Requests leave in order. Merged requests wait for their fill
// and misses for their miss buffer entry. The head is offered to a
// decompressor straight from the head register, and an offer that is not
// taken at once is held unchanged until it is. Retire markers leave the queue
// as they enter it and wait beside it, per plane, until the requests queued
// ahead of them have been dispatched, the loads of those requests are done
// and no fill still targets the rows. Only then are the rows freed, so
// dispatch never waits for a retirement.

module bdn_fetch_dispatch
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic job_abort,

    // Queue entries from the lookup
    input  logic                     lookup_queue_valid,
    input  queue_entry_t             lookup_queue_entry,
    input  logic                     lookup_retire,
    input  logic         [ROW_W-1:0] lookup_retire_upto,
    output logic         [QUEUE_W:0] queue_count,

    // Fill ends, one cycle after their index write
    input logic       fill_done_valid,
    input fill_done_t fill_done,

    // Miss buffer
    output logic                                            miss_request_valid,
    output logic            [      QUEUE_W-1:0]             miss_request_slot,
    output tile_pos_t                                       miss_request_pos,
    input  logic                                            miss_assign_valid,
    input  logic            [      QUEUE_W-1:0]             miss_assign_slot,
    input  logic            [       MISS_W-1:0]             miss_assign_entry,
    input  logic                                            miss_assign_none,
    output logic            [       MISS_W-1:0]             miss_query_entry,
    input  miss_status_t                                    miss_query_status,
    output logic            [              2:0]             miss_release_valid,
    output logic            [              2:0][MISS_W-1:0] miss_release_entry,
    output logic                                            miss_stream_valid,
    output logic                                            miss_stream_target,
    output stream_request_t                                 miss_stream_request,
    input  logic            [DECOMPRESSORS-1:0]             miss_stream_room,

    // Retirement
    output logic             retire_plane,
    output logic [ROW_W-1:0] retire_upto,
    input  logic             tracker_retire_busy,
    input  logic             prefetch_retire_busy,
    output logic             fch_rng_free_valid,
    output logic             fch_rng_free_plane,
    output logic [ROW_W-1:0] fch_rng_free_upto,
    input  logic             rng_fch_free_ready,

    // Ring loads
    output logic          fch_rng_load_valid,
    output load_request_t fch_rng_load_request,
    input  logic          rng_fch_load_ready,

    // Decompressors and routes
    output logic      [DECOMPRESSORS-1:0] fch_dcp_valid,
    output dispatch_t [DECOMPRESSORS-1:0] fch_dcp_dispatch,
    input  logic      [DECOMPRESSORS-1:0] dcp_fch_ready,
    input  logic      [DECOMPRESSORS-1:0] dcp_fch_load_done,
    output logic                          fch_apt_route_valid,
    output logic                          fch_apt_route_dcp,

    output logic dispatch_idle
);

  localparam int unsigned OWED_W = $clog2(LOAD_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    LOAD_NONE = 2'd0,
    LOAD_RING = 2'd1,
    LOAD_MISS = 2'd2
  } load_kind_e;

  // A retire marker counts the requests still queued ahead of it
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] upto;
    logic [QUEUE_W:0] ahead;
  } marker_t;

  // Queue storage
  queue_entry_t [QUEUE_DEPTH-1:0] entry_q;
  logic [QUEUE_DEPTH-1:0] assigned_q;
  logic [QUEUE_DEPTH-1:0] miss_none_q;
  logic [QUEUE_DEPTH-1:0][MISS_W-1:0] miss_entry_q;
  logic [QUEUE_W-1:0] head_q;
  logic [QUEUE_W-1:0] tail_q;
  logic [QUEUE_W:0] count_q;

  // Head
  logic head_valid;
  queue_entry_t head;
  logic head_assigned;
  logic head_miss_none;
  logic [MISS_W-1:0] head_miss_entry;
  logic [QUEUE_W-1:0] head_next_q;
  logic head_load;
  logic [QUEUE_W-1:0] load_slot;
  logic load_from_push;
  logic load_any;
  queue_entry_t load_entry;
  logic load_assigned;
  logic load_miss_none;
  logic [MISS_W-1:0] load_miss_entry;
  logic free_fire;
  logic [DECOMPRESSORS-1:0] shared_match;
  logic shared;
  logic shared_target;
  logic head_ready;
  load_source_e commit_source;
  fault_cause_e commit_cause;
  tile_header_t commit_header;
  logic [DECOMPRESSORS-1:0] compatible;
  logic commit_target;
  logic commit_any;
  logic commit;
  load_kind_e commit_load;
  logic commit_release;

  // Offer to a decompressor
  logic live_valid;
  dispatch_t live_dispatch;
  load_kind_e live_load;
  logic held_q;
  logic held_target_q;
  dispatch_t held_dispatch_q;
  load_kind_e held_load_q;
  logic held_release_q;
  logic [MISS_W-1:0] held_entry_q;
  logic [SECTOR_W-1:0] held_sector_q;
  logic out_valid;
  logic out_target;
  dispatch_t out_dispatch;
  load_kind_e out_load;
  logic out_release;
  logic [MISS_W-1:0] out_entry;
  logic [SECTOR_W-1:0] out_sector;
  logic out_fire;

  logic [DECOMPRESSORS-1:0] last_valid_q;
  tile_pos_t [DECOMPRESSORS-1:0] last_pos_q;
  logic [DECOMPRESSORS-1:0] ready_q;
  logic prefer_q;

  // Loads owed per decompressor
  logic [DECOMPRESSORS-1:0] owed_push;
  logic [DECOMPRESSORS-1:0] owed_valid;
  load_owed_t [DECOMPRESSORS-1:0] owed_head;
  logic [DECOMPRESSORS-1:0][OWED_W-1:0] owed_count;
  logic [DECOMPRESSORS-1:0][OWED_W-1:0] ring_owed_q;
  logic [DECOMPRESSORS-1:0][OWED_W-1:0] miss_owed_q;
  logic ring_push;
  load_request_t ring_request;
  load_request_t ring_head;
  logic ring_waiting;
  logic ring_bypass;
  logic ring_room;
  logic [2:0] ring_count;

  // Retirement
  marker_t [1:0] waiting_q;
  marker_t [1:0] active_q;
  retire_stage_e [1:0] stage_q;
  logic [1:0][DECOMPRESSORS-1:0][OWED_W-1:0] loads_q;
  logic [DECOMPRESSORS-1:0] load_pop;
  logic marker_push;
  logic [QUEUE_W:0] marker_ahead;
  logic [1:0] free_wanted;
  logic check_plane;
  logic free_lock_q;
  logic lock_plane_q;
  logic turn_q;

  assign queue_count = count_q;

  // Head register. The oldest entry is copied out of the array so that the
  // dispatch decision starts from flops. It is read from the slot after the
  // head whenever a head is held, which keeps the commit off the read mux,
  // and an entry pushed into an empty queue goes straight in.
  assign head_load = !head_valid || commit;
  assign load_slot = head_valid ? head_next_q : head_q;
  assign load_from_push = (count_q == (QUEUE_W + 1)'(head_valid));
  assign load_any = !load_from_push || lookup_queue_valid;

  always_comb begin
    load_entry = load_from_push ? lookup_queue_entry : entry_q[load_slot];
    load_assigned = !load_from_push && assigned_q[load_slot];
    load_miss_none = miss_none_q[load_slot];
    load_miss_entry = miss_entry_q[load_slot];
    if (!load_from_push && fill_done_valid && load_entry.wait_fill
        && load_entry.pos == fill_done.pos) begin
      load_entry.wait_fill = 1'b0;
      if (fill_done.failed) begin
        load_entry.source = SOURCE_CONCEAL;
        load_entry.cause  = fill_done.cause;
      end
    end
    if (!load_from_push && miss_assign_valid && miss_assign_slot == load_slot) begin
      load_assigned   = 1'b1;
      load_miss_none  = miss_assign_none;
      load_miss_entry = miss_assign_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid    <= 1'b0;
      head_assigned <= 1'b0;
      head_next_q   <= QUEUE_W'(1);
    end else begin
      if (head_load) begin
        head_valid    <= load_any;
        head_assigned <= load_assigned;
        if (head_valid) head_next_q <= head_next_q + 1'b1;
      end else if (miss_assign_valid && miss_assign_slot == head_q) begin
        head_assigned <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head            <= load_entry;
      head_miss_none  <= load_miss_none;
      head_miss_entry <= load_miss_entry;
    end else begin
      if (fill_done_valid && head.wait_fill && head.pos == fill_done.pos) begin
        head.wait_fill <= 1'b0;
        if (fill_done.failed) begin
          head.source <= SOURCE_CONCEAL;
          head.cause  <= fill_done.cause;
        end
      end
      if (miss_assign_valid && miss_assign_slot == head_q) begin
        head_miss_none  <= miss_assign_none;
        head_miss_entry <= miss_assign_entry;
      end
    end
  end

  assign miss_request_valid = lookup_queue_valid && lookup_queue_entry.source == SOURCE_MISS;
  assign miss_request_slot = tail_q;
  assign miss_request_pos = lookup_queue_entry.pos;
  assign miss_query_entry = head_miss_entry;

  // Retire markers. Each plane has one marker in progress and one waiting,
  // and a newer marker of the plane replaces the waiting one, because the
  // window only moves down and the newer one covers the older rows too.
  assign marker_push = lookup_retire;
  assign marker_ahead = count_q - (QUEUE_W + 1)'(commit);

  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_load_pop
    assign load_pop[d] = dcp_fch_load_done[d] && owed_valid[d];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      active_q  <= '0;
      stage_q   <= '{default: RETIRE_AHEAD};
      loads_q   <= '0;
    end else if (job_start) begin
      waiting_q <= '0;
      active_q  <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        marker_t waiting;
        marker_t active;
        logic move;
        waiting = waiting_q[p];
        active  = active_q[p];
        if (commit && waiting.ahead != '0) waiting.ahead = waiting.ahead - 1'b1;
        if (commit && active.ahead != '0) active.ahead = active.ahead - 1'b1;
        move = waiting.valid && !active.valid;

        // In progress: requests ahead, then their loads, then the free
        if (move) begin
          active = waiting;
          stage_q[p] <= RETIRE_AHEAD;
        end else if (active.valid) begin
          unique case (stage_q[p])
            RETIRE_AHEAD: begin
              // Loads dispatched after the marker may be counted too, which
              // only delays the free
              if (active_q[p].ahead == '0) begin
                for (int d = 0; d < DECOMPRESSORS; d++) begin
                  loads_q[p][d] <= owed_count[d] - OWED_W'(load_pop[d]);
                end
                stage_q[p] <= RETIRE_LOADS;
              end
            end
            RETIRE_LOADS: begin
              for (int d = 0; d < DECOMPRESSORS; d++) begin
                if (load_pop[d] && loads_q[p][d] != '0) loads_q[p][d] <= loads_q[p][d] - 1'b1;
              end
              if (loads_q[p] == '0) stage_q[p] <= RETIRE_FREE;
            end
            default: begin
              if (free_fire && check_plane == 1'(p)) active.valid = 1'b0;
            end
          endcase
        end

        if (move) waiting.valid = 1'b0;
        if (marker_push && lookup_queue_entry.pos.plane == 1'(p)) begin
          waiting = '{valid: 1'b1, upto: lookup_retire_upto, ahead: marker_ahead};
        end
        waiting_q[p] <= waiting;
        active_q[p]  <= active;
      end
    end
  end

  // One plane at a time is checked for fills and freed, and a free that has
  // started keeps its plane until the ring has taken the whole range
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      free_wanted[p] = active_q[p].valid && stage_q[p] == RETIRE_FREE;
    end
    if (free_lock_q) check_plane = lock_plane_q;
    else if (free_wanted == 2'b11) check_plane = turn_q;
    else check_plane = !free_wanted[0];
  end

  assign retire_plane = check_plane;
  assign retire_upto = active_q[check_plane].upto;
  assign fch_rng_free_valid = free_wanted[check_plane]
      && (free_lock_q || (!tracker_retire_busy && !prefetch_retire_busy));
  assign fch_rng_free_plane = check_plane;
  assign fch_rng_free_upto = active_q[check_plane].upto;
  assign free_fire = fch_rng_free_valid && rng_fch_free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_lock_q  <= 1'b0;
      lock_plane_q <= 1'b0;
      turn_q       <= 1'b0;
    end else begin
      free_lock_q  <= fch_rng_free_valid && !rng_fch_free_ready;
      lock_plane_q <= check_plane;
      if (!fch_rng_free_valid) turn_q <= !turn_q;
    end
  end

  // Same tile as a decompressor's previous dispatch
  always_comb begin
    for (int d = 0; d < DECOMPRESSORS; d++) begin
      shared_match[d] = last_valid_q[d] && (last_pos_q[d] == head.pos);
    end
  end

  assign shared = !job_abort && (shared_match != '0);
  assign shared_target = !shared_match[0];

  // Readiness and the source the decompressor will see
  always_comb begin
    commit_source = head.source;
    commit_cause = head.cause;
    commit_header = head.header;
    head_ready = 1'b0;
    commit_load = LOAD_NONE;
    commit_release = 1'b0;
    if (head.source == SOURCE_MISS) begin
      commit_header  = miss_query_status.header;
      commit_release = head_assigned && !head_miss_none;
    end
    if (job_abort) begin
      head_ready = (head.source != SOURCE_MISS) || head_assigned;
      commit_source = SOURCE_CONCEAL;
    end else if (shared) begin
      head_ready = (head.source != SOURCE_MISS) || head_assigned;
    end else begin
      unique case (head.source)
        SOURCE_RING: begin
          head_ready  = !head.wait_fill;
          commit_load = LOAD_RING;
        end
        SOURCE_MISS: begin
          if (head_assigned && head_miss_none) begin
            head_ready = 1'b1;
            commit_source = SOURCE_CONCEAL;
          end else if (head_assigned && miss_query_status.failed) begin
            head_ready = 1'b1;
            commit_source = SOURCE_CONCEAL;
            commit_cause = miss_query_status.cause;
          end else if (head_assigned && miss_query_status.ready) begin
            head_ready = 1'b1;
            commit_load = LOAD_MISS;
            commit_release = 1'b0;
          end
        end
        default: head_ready = 1'b1;
      endcase
    end
  end

  // Decompressor choice. A load may only follow loads of the same source to
  // the same decompressor, because the two word inputs are not ordered.
  always_comb begin
    for (int d = 0; d < DECOMPRESSORS; d++) begin
      compatible[d] = owed_count[d] < OWED_W'(LOAD_FIFO_DEPTH - 1);
      if (commit_load == LOAD_RING) begin
        compatible[d] = compatible[d] && (miss_owed_q[d] == '0) && ring_room;
      end
      if (commit_load == LOAD_MISS) begin
        compatible[d] = compatible[d] && (ring_owed_q[d] == '0) && miss_stream_room[d];
      end
    end
    commit_any = compatible != '0;
    if (shared) begin
      commit_target = shared_target;
      commit_any = 1'b1;
    end else if (compatible == 2'b11) begin
      if (ready_q[0] != ready_q[1]) commit_target = ready_q[1];
      else if (owed_count[0] != owed_count[1]) commit_target = owed_count[1] < owed_count[0];
      else commit_target = prefer_q;
    end else begin
      commit_target = !compatible[0];
    end
  end

  assign live_valid = head_valid && head_ready && commit_any;
  assign commit = out_fire;

  // Queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (lookup_queue_valid) tail_q <= tail_q + 1'b1;
      if (commit) head_q <= head_q + 1'b1;
      if (lookup_queue_valid != commit) begin
        count_q <= lookup_queue_valid ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assigned_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (lookup_queue_valid && tail_q == QUEUE_W'(q)) assigned_q[q] <= 1'b0;
        else if (miss_assign_valid && miss_assign_slot == QUEUE_W'(q)) assigned_q[q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (lookup_queue_valid && tail_q == QUEUE_W'(q)) begin
        entry_q[q] <= lookup_queue_entry;
      end else begin
        if (fill_done_valid && entry_q[q].wait_fill && entry_q[q].pos == fill_done.pos) begin
          entry_q[q].wait_fill <= 1'b0;
          if (fill_done.failed) begin
            entry_q[q].source <= SOURCE_CONCEAL;
            entry_q[q].cause  <= fill_done.cause;
          end
        end
      end
      if (miss_assign_valid && miss_assign_slot == QUEUE_W'(q)) begin
        miss_entry_q[q] <= miss_assign_entry;
        miss_none_q[q]  <= miss_assign_none;
      end
    end
  end

  // Offer, held while the decompressor is not ready
  assign live_dispatch = '{
          pos: head.pos,
          header: commit_header,
          source: commit_source,
          cause: commit_cause,
          slverr: job_abort,
          shared: shared
      };
  assign live_load = shared ? LOAD_NONE : commit_load;

  assign out_valid = held_q || live_valid;
  assign out_target = held_q ? held_target_q : commit_target;
  assign out_dispatch = held_q ? held_dispatch_q : live_dispatch;
  assign out_load = held_q ? held_load_q : live_load;
  assign out_release = held_q ? held_release_q : commit_release;
  assign out_entry = held_q ? held_entry_q : head_miss_entry;
  assign out_sector = held_q ? held_sector_q : head.sector;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= out_valid && !out_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_target_q   <= 1'b0;
      held_dispatch_q <= '0;
      held_load_q     <= LOAD_NONE;
      held_release_q  <= 1'b0;
      held_entry_q    <= '0;
      held_sector_q   <= '0;
    end else if (!held_q && live_valid) begin
      held_target_q   <= commit_target;
      held_dispatch_q <= live_dispatch;
      held_load_q     <= live_load;
      held_release_q  <= commit_release;
      held_entry_q    <= head_miss_entry;
      held_sector_q   <= head.sector;
    end
  end

  always_comb begin
    for (int d = 0; d < DECOMPRESSORS; d++) begin
      fch_dcp_valid[d] = out_valid && (out_target == 1'(d));
      fch_dcp_dispatch[d] = out_dispatch;
    end
  end

  assign out_fire = out_valid && dcp_fch_ready[out_target];
  assign fch_apt_route_valid = out_fire;
  assign fch_apt_route_dcp = out_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= '0;
      last_pos_q   <= '0;
      ready_q      <= '0;
      prefer_q     <= 1'b0;
    end else begin
      ready_q <= dcp_fch_ready;
      if (job_start) begin
        last_valid_q <= '0;
      end else if (commit) begin
        last_valid_q[out_target] <= !out_dispatch.slverr;
        last_pos_q[out_target] <= head.pos;
        prefer_q <= !out_target;
      end
    end
  end

  // A ring load goes out in its dispatch cycle when none is waiting, and
  // queues behind the waiting ones otherwise. This takes a cycle off the
  // first beat of a ring hit, at the price of a path from the decompressor's
  // ready to the ring's load valid.
  assign ring_push = out_fire && out_load == LOAD_RING;
  assign ring_room = ring_count < 3'd3;
  assign ring_request = '{
          target: out_target,
          plane: out_dispatch.pos.plane,
          sector: out_sector,
          sectors: out_dispatch.header.sectors
      };
  assign ring_bypass = ring_push && !ring_waiting;
  assign fch_rng_load_valid = ring_waiting || ring_bypass;
  assign fch_rng_load_request = ring_waiting ? ring_head : ring_request;

  bdn_fifo #(
      .WIDTH($bits(load_request_t)),
      .DEPTH(4)
  ) u_ring_load_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ring_push && !(ring_bypass && rng_fch_load_ready)),
      .push_data(ring_request),
      /* verilator lint_off PINCONNECTEMPTY */  // credits leave room
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_valid(ring_waiting),
      .pop_data(ring_head),
      .pop_ready(ring_waiting && rng_fch_load_ready),
      .count(ring_count)
  );

  assign miss_stream_valid   = out_fire && out_load == LOAD_MISS;
  assign miss_stream_target  = out_target;
  assign miss_stream_request = '{entry: out_entry, sectors: out_dispatch.header.sectors};

  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_owed
    assign owed_push[d] = out_fire && out_target == 1'(d) && out_load != LOAD_NONE;

    bdn_fifo #(
        .WIDTH($bits(load_owed_t)),
        .DEPTH(LOAD_FIFO_DEPTH)
    ) u_owed_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(owed_push[d]),
        .push_data ({out_load == LOAD_MISS, out_entry}),
        /* verilator lint_off PINCONNECTEMPTY */  // credits leave room
        .push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop_valid (owed_valid[d]),
        .pop_data  (owed_head[d]),
        .pop_ready (dcp_fch_load_done[d]),
        .count     (owed_count[d])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_owed_q[d] <= '0;
        miss_owed_q[d] <= '0;
      end else begin
        logic ring_up;
        logic ring_down;
        logic miss_up;
        logic miss_down;
        ring_up   = owed_push[d] && out_load == LOAD_RING;
        miss_up   = owed_push[d] && out_load == LOAD_MISS;
        ring_down = dcp_fch_load_done[d] && owed_valid[d] && !owed_head[d].miss;
        miss_down = dcp_fch_load_done[d] && owed_valid[d] && owed_head[d].miss;
        if (ring_up != ring_down)
          ring_owed_q[d] <= ring_up ? ring_owed_q[d] + 1'b1 : ring_owed_q[d] - 1'b1;
        if (miss_up != miss_down)
          miss_owed_q[d] <= miss_up ? miss_owed_q[d] + 1'b1 : miss_owed_q[d] - 1'b1;
      end
    end

    assign miss_release_valid[d+1] = dcp_fch_load_done[d] && owed_valid[d] && owed_head[d].miss;
    assign miss_release_entry[d+1] = owed_head[d].entry;
  end

  // Shared and concealed dispatches give their miss entry back at once
  assign miss_release_valid[0] = out_fire && out_release;
  assign miss_release_entry[0] = out_entry;

  assign dispatch_idle = (count_q == '0) && !held_q && (owed_count == '0) && (ring_count == '0)
      && !waiting_q[0].valid && !waiting_q[1].valid && !active_q[0].valid && !active_q[1].valid;

endmodule
