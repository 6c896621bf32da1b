// Prefetcher. Each plane reads its header rows up to two rows ahead inside its
// window and walks the window in raster order, choosing the plane that is less
// far ahead of the codec. A walked tile takes its header from the cache,
// allocates ring sectors, writes its index entry and issues the fill read, in
// that order, so the in-flight entry is always written before the fill can
// complete. Each plane has its own lookup credits and result queue, so a plane
// whose region is full never holds up the other plane's walk or allocations.
// A verify mark of a tile that the walk has not written yet is held here and
// goes with the tile's fill when the walk reaches it.

module bdn_fetch_prefetch
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // frame size and windows only
    input job_desc_t                  job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       job_active,
    input logic                       job_start,
    input logic                       job_drain,
    input logic                       job_abort,
    input logic      [1:0][ROW_W-1:0] rng_fch_window_first,
    input logic      [1:0][ROW_W-1:0] rng_fch_tail_row,

    // Header lookup
    input  logic           miss_lookup_valid,
    output logic           prefetch_lookup_valid,
    output tile_pos_t      prefetch_lookup_pos,
    /* verilator lint_off UNUSEDSIGNAL */  // the result is timed by the lookup pipe
    input  logic           hdr_fch_lookup_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  header_lookup_t hdr_fch_lookup,

    // Ring allocation
    output logic                 fch_rng_alloc_valid,
    output logic                 fch_rng_alloc_plane,
    output logic [    ROW_W-1:0] fch_rng_alloc_row,
    output logic [SECTORS_W-1:0] fch_rng_alloc_sectors,
    input  logic                 rng_fch_alloc_ready,
    input  logic [ SECTOR_W-1:0] rng_fch_alloc_sector,

    // Index writes
    output logic         prefetch_index_valid,
    output tile_pos_t    prefetch_index_pos,
    output index_entry_t prefetch_index_entry,
    input  logic         prefetch_index_ready,

    // Reads
    output logic          prefetch_tracker_valid,
    output read_request_t prefetch_tracker_request,
    input  logic          tracker_prefetch_ready,
    input  logic          index_mark_valid,
    input  tile_pos_t     index_mark_pos,
    input  fault_cause_e  index_mark_cause,
    input  logic          verify_mark_valid,
    input  tile_pos_t     verify_mark_pos,
    input  fault_cause_e  verify_mark_cause,
    input  logic          tracker_event_fire,
    /* verilator lint_off UNUSEDSIGNAL */  // header row ends only
    input  read_event_t   tracker_event,
    /* verilator lint_on UNUSEDSIGNAL */

    // Retirement check
    input  logic             retire_plane,
    input  logic [ROW_W-1:0] retire_upto,
    output logic             prefetch_retire_busy,

    output logic prefetch_idle
);

  localparam int unsigned CREDITS = 4;
  localparam int unsigned HELD_MARKS = 4;
  localparam int unsigned HEADER_AHEAD = 2;
  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);
  // Lookups in flight never exceed both planes' credits, so a walk order
  // number of one bit more than that compares any two of them
  localparam int unsigned ORDER_W = $clog2(2 * CREDITS) + 1;
  localparam int unsigned ITEM_W = ORDER_W + $bits(tile_pos_t) + $bits(header_lookup_t);

  typedef struct packed {
    tile_pos_t    pos;
    index_entry_t entry;
    logic         read;
  } walk_stage_t;

  logic enabled;

  // Per plane walk and header row state
  logic [1:0][ROW_W:0] walk_row_q;
  logic [1:0][COL_W-1:0] walk_col_q;
  logic [1:0][ROW_W:0] header_next_q;
  logic [1:0][ROW_W:0] header_ready_q;
  logic [1:0][1:0] header_done_q;
  logic [1:0] header_idle;
  logic [1:0] header_jump;
  logic prefer_luma_q;

  logic [1:0][ROW_W:0] plane_rows;
  logic [1:0][ROW_W:0] tail_limit;
  logic [1:0][ROW_W:0] window_limit;
  logic [1:0][ROW_W:0] first_row;
  logic [1:0][ROW_W:0] lead;
  logic [1:0] behind;
  logic [1:0] walk_ok;
  logic [1:0] header_ok;
  logic walk_plane;
  logic walk_any;
  logic walk_fire;
  logic last_col;

  // Lookup pipe and result queues
  logic [1:0] pipe_valid_q;
  tile_pos_t [1:0] pipe_pos_q;
  logic [1:0][ORDER_W-1:0] pipe_order_q;
  logic [ORDER_W-1:0] walk_order_q;
  logic [1:0][COUNT_W-1:0] credit_q;
  logic [1:0] walk_take;
  logic [1:0] item_push;
  logic [1:0] item_valid;
  logic [1:0][ITEM_W-1:0] item_data;
  logic [1:0] item_pop;
  logic [1:0][COUNT_W-1:0] item_count;
  tile_pos_t [1:0] item_pos;
  header_lookup_t [1:0] item_lookup;
  logic [1:0][ORDER_W-1:0] item_order;
  logic [ORDER_W-1:0] order_gap;
  logic [1:0] item_stale;

  // Allocation order
  logic head_plane;
  logic head_valid;
  logic head_take;
  tile_pos_t head_pos;
  header_lookup_t head_lookup;
  logic [1:0] blocked_q;
  logic [1:0][ROW_W-1:0] tail_seen_q;
  logic [1:0] tail_moved;

  logic [1:0] done_valid_q;
  logic [1:0] done_plane_q;
  logic [1:0][ROW_W-1:0] done_row_q;

  walk_stage_t write_stage_q;
  logic write_valid_q;
  logic write_load;
  walk_stage_t write_next;
  logic write_leave;
  /* verilator lint_off UNUSEDSIGNAL */  // every tile in this stage reads
  walk_stage_t read_stage_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_valid_q;
  logic read_leave;
  logic read_mark_hit;
  logic read_marked_q;
  fault_cause_e read_mark_cause_q;
  logic header_request;
  logic header_plane;

  // Held verify marks
  logic [1:0] walked_valid_q;
  logic [1:0][ROW_W-1:0] walked_row_q;
  logic [1:0][COL_W-1:0] walked_col_q;
  logic mark_ahead;
  logic [HELD_MARKS-1:0] held_valid_q;
  tile_pos_t [HELD_MARKS-1:0] held_pos_q;
  fault_cause_e [HELD_MARKS-1:0] held_cause_q;
  logic [HELD_MARKS-1:0] held_same;
  logic [HELD_MARKS-1:0] held_hit;
  logic [HELD_MARKS-1:0] held_gone;
  logic [HELD_MARKS-1:0] held_push;
  logic write_held;
  fault_cause_e write_held_cause;

  assign enabled = job_active && !job_start && !job_drain && !job_abort;

  // Plane limits
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      first_row[p] = {1'b0, rng_fch_window_first[p]};
      plane_rows[p] = (p == 0) ? job_desc.height_rows : {1'b0, job_desc.height_rows[ROW_W:1]};
      tail_limit[p] = {1'b0, rng_fch_tail_row[p]}
          + ((p == 0) ? (ROW_W + 1)'(LUMA_SLOTS) : (ROW_W + 1)'(CHROMA_SLOTS));
      window_limit[p] = first_row[p] + (ROW_W + 1)'(job_desc.window_rows[p]);
      lead[p] = walk_row_q[p] - first_row[p];
      behind[p] = walk_row_q[p] < first_row[p];
      walk_ok[p] = enabled && !behind[p] && (walk_row_q[p] < plane_rows[p])
          && (walk_row_q[p] < tail_limit[p]) && (walk_row_q[p] < window_limit[p])
          && (header_ready_q[p] > walk_row_q[p]) && (credit_q[p] != COUNT_W'(CREDITS));
      header_idle[p] = header_next_q[p] == header_ready_q[p];
      header_jump[p] = enabled && header_idle[p] && (header_next_q[p] < first_row[p]);
      header_ok[p] = enabled && (header_next_q[p] >= first_row[p])
          && (header_next_q[p] < plane_rows[p]) && (header_next_q[p] < window_limit[p])
          && (header_next_q[p] - header_ready_q[p] < (ROW_W + 1)'(HEADER_AHEAD))
          && (header_next_q[p] <= walk_row_q[p] + (ROW_W + 1)'(HEADER_AHEAD))
          && (header_next_q[p] < tail_limit[p]);
    end
  end

  // Plane choice, by how far each is ahead of its window start
  always_comb begin
    logic [ROW_W+1:0] chroma_lead;
    chroma_lead = {lead[1], 1'b0};
    walk_any = walk_ok[0] || walk_ok[1];
    if (walk_ok[0] && walk_ok[1]) begin
      if ({1'b0, lead[0]} == chroma_lead) walk_plane = !prefer_luma_q;
      else walk_plane = ({1'b0, lead[0]} > chroma_lead);
    end else begin
      walk_plane = !walk_ok[0];
    end
  end

  assign prefetch_lookup_valid = walk_any && !miss_lookup_valid;
  assign prefetch_lookup_pos = '{
          plane: walk_plane,
          row: walk_row_q[walk_plane][ROW_W-1:0],
          col: walk_col_q[walk_plane]
      };
  assign walk_fire = prefetch_lookup_valid;
  assign last_col = ({1'b0, walk_col_q[walk_plane]} == job_desc.width_tiles - 1'b1);

  // Walk position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_row_q    <= '0;
      walk_col_q    <= '0;
      prefer_luma_q <= 1'b0;
    end else if (job_start) begin
      walk_row_q    <= '0;
      walk_col_q    <= '0;
      prefer_luma_q <= 1'b0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (enabled && behind[p]) begin
          walk_row_q[p] <= first_row[p];
          walk_col_q[p] <= '0;
        end else if (walk_fire && walk_plane == 1'(p)) begin
          if (last_col) begin
            walk_row_q[p] <= walk_row_q[p] + 1'b1;
            walk_col_q[p] <= '0;
          end else begin
            walk_col_q[p] <= walk_col_q[p] + 1'b1;
          end
        end
      end
      if (walk_fire && walk_ok[0] && walk_ok[1]) prefer_luma_q <= walk_plane;
    end
  end

  // Header rows, up to two outstanding per plane and completing in any order.
  // A row counts as cached two cycles after its last beat, to leave the
  // header manager time to write it. The header rows only jump to the window
  // start when none is in flight, so a late row never marks a new one done.
  // Rows behind the window start are never requested, or the rows left
  // behind by a window that skipped forward would keep one in flight and
  // hold off the jump.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= '0;
      done_plane_q <= '0;
      done_row_q   <= '0;
    end else begin
      done_valid_q[0] <= tracker_event_fire && tracker_event.last
          && tracker_event.kind == READ_HEADER_ROW;
      done_plane_q[0] <= tracker_event.pos.plane;
      done_row_q[0] <= tracker_event.pos.row;
      done_valid_q[1] <= done_valid_q[0];
      done_plane_q[1] <= done_plane_q[0];
      done_row_q[1] <= done_row_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_next_q  <= '0;
      header_ready_q <= '0;
      header_done_q  <= '0;
    end else if (job_start) begin
      header_next_q  <= '0;
      header_ready_q <= '0;
      header_done_q  <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        logic [1:0] done;
        done = header_done_q[p];
        if (done_valid_q[1] && done_plane_q[1] == 1'(p)) done[done_row_q[1][0]] = 1'b1;
        if (header_jump[p]) begin
          header_next_q[p]  <= first_row[p];
          header_ready_q[p] <= first_row[p];
        end else begin
          if (header_request && tracker_prefetch_ready && header_plane == 1'(p)) begin
            header_next_q[p] <= header_next_q[p] + 1'b1;
          end
          if (done[header_ready_q[p][0]]) begin
            done[header_ready_q[p][0]] = 1'b0;
            header_ready_q[p] <= header_ready_q[p] + 1'b1;
          end
        end
        header_done_q[p] <= done;
      end
    end
  end

  assign header_request = header_ok[0] || header_ok[1];
  assign header_plane   = !header_ok[0];

  // Lookup results arrive two cycles after the lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
      pipe_pos_q   <= '0;
      pipe_order_q <= '0;
      walk_order_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], walk_fire};
      pipe_pos_q   <= {pipe_pos_q[0], prefetch_lookup_pos};
      pipe_order_q <= {pipe_order_q[0], walk_order_q};
      if (walk_fire) walk_order_q <= walk_order_q + 1'b1;
    end
  end

  assign walk_take = {walk_fire && walk_plane, walk_fire && !walk_plane};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_q <= '0;
    else begin
      for (int p = 0; p < 2; p++) begin
        if (walk_take[p] != item_pop[p])
          credit_q[p] <= walk_take[p] ? credit_q[p] + 1'b1 : credit_q[p] - 1'b1;
      end
    end
  end

  // One result queue per plane. A stale result leaves on its own.
  for (genvar p = 0; p < 2; p++) begin : g_queue
    assign item_push[p] = pipe_valid_q[1] && pipe_pos_q[1].plane == 1'(p);

    bdn_fifo #(
        .WIDTH(ITEM_W),
        .DEPTH(CREDITS)
    ) u_lookup_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(item_push[p]),
        .push_data ({pipe_order_q[1], pipe_pos_q[1], hdr_fch_lookup}),
        /* verilator lint_off PINCONNECTEMPTY */  // credits leave room
        .push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop_valid (item_valid[p]),
        .pop_data  (item_data[p]),
        .pop_ready (item_pop[p]),
        .count     (item_count[p])
    );

    assign {item_order[p], item_pos[p], item_lookup[p]} = item_data[p];
    assign item_stale[p] = !enabled || ({1'b0, item_pos[p].row} < first_row[p]);
    assign item_pop[p] = item_valid[p] && (item_stale[p] || (head_take && head_plane == 1'(p)));
  end

  // Allocation order. The heads leave in walk order, except that a plane
  // whose head found its region full gives way to the other until that head
  // leaves or the plane's tail row moves, because region space only comes
  // back with the tail. The flag only orders the queues, so it never blocks a
  // plane.
  assign tail_moved = {
    rng_fch_tail_row[1] != tail_seen_q[1], rng_fch_tail_row[0] != tail_seen_q[0]
  };
  assign order_gap = item_order[1] - item_order[0];

  always_comb begin
    if (item_valid == 2'b11) begin
      if (blocked_q[0] != blocked_q[1]) head_plane = blocked_q[0];
      else head_plane = order_gap[ORDER_W-1];
    end else begin
      head_plane = !item_valid[0];
    end
  end

  assign head_valid = item_valid[head_plane] && !item_stale[head_plane];
  assign head_pos = item_pos[head_plane];
  assign head_lookup = item_lookup[head_plane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q   <= '0;
      tail_seen_q <= '0;
    end else begin
      tail_seen_q <= rng_fch_tail_row;
      for (int p = 0; p < 2; p++) begin
        if (job_start || item_pop[p] || tail_moved[p]) blocked_q[p] <= 1'b0;
        else if (fch_rng_alloc_valid && !rng_fch_alloc_ready && head_plane == 1'(p))
          blocked_q[p] <= 1'b1;
      end
    end
  end

  // Allocate and build the index entry
  assign write_load = !write_valid_q || write_leave;
  assign fch_rng_alloc_valid = head_valid && write_load && head_lookup.status == LOOKUP_VALID;
  assign fch_rng_alloc_plane = head_plane;
  assign fch_rng_alloc_row = head_pos.row;
  assign fch_rng_alloc_sectors = head_lookup.header.sectors;

  always_comb begin
    head_take = 1'b0;
    if (head_valid) begin
      if (head_lookup.status == LOOKUP_VALID)
        head_take = fch_rng_alloc_valid && rng_fch_alloc_ready;
      else head_take = write_load;
    end
  end

  always_comb begin
    write_next.pos = head_pos;
    write_next.read = 1'b0;
    write_next.entry = '0;
    write_next.entry.header = head_lookup.header;
    unique case (head_lookup.status)
      LOOKUP_VALID: begin
        write_next.read = 1'b1;
        write_next.entry.state = ENTRY_INFLIGHT;
        write_next.entry.sector = rng_fch_alloc_sector;
      end
      LOOKUP_FAULTED: begin
        write_next.entry.state = ENTRY_FAULTED;
        write_next.entry.cause = head_lookup.cause;
      end
      default: begin
        write_next.entry.state = ENTRY_EMPTY;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_valid_q <= 1'b0;
    else if (write_load) write_valid_q <= head_take;
  end

  always_ff @(posedge clk) begin
    if (write_load && head_take) write_stage_q <= write_next;
  end

  // Index write, then the fill read. A held mark of a tile without a header
  // turns the tile faulted here, because no fill will write it.
  assign prefetch_index_valid = write_valid_q && (!write_stage_q.read || !read_valid_q || read_leave);
  assign prefetch_index_pos = write_stage_q.pos;
  assign write_leave = prefetch_index_valid && prefetch_index_ready;

  always_comb begin
    prefetch_index_entry = write_stage_q.entry;
    if (write_held && write_stage_q.entry.state == ENTRY_EMPTY) begin
      prefetch_index_entry.state = ENTRY_FAULTED;
      prefetch_index_entry.cause = write_held_cause;
    end
  end

  // Verify marks ahead of the walk. A verify read can end before the walk
  // reaches its tile, after a miss of a tile ahead of the walk. Index writes
  // of such a tile are lost, to the row slot check or to the walk's in-flight
  // write, so we keep the mark until the walk writes the tile. Walk writes of
  // a plane come in raster order, so a tile is ahead when it comes after the
  // plane's last walk write. Rows below the tail row are never walked again,
  // and their marks leave. A mark that finds every entry in use is dropped.
  assign mark_ahead = verify_mark_valid
      && verify_mark_pos.row >= rng_fch_tail_row[verify_mark_pos.plane]
      && (!walked_valid_q[verify_mark_pos.plane]
          || verify_mark_pos.row > walked_row_q[verify_mark_pos.plane]
          || (verify_mark_pos.row == walked_row_q[verify_mark_pos.plane]
              && verify_mark_pos.col > walked_col_q[verify_mark_pos.plane]));

  always_comb begin
    held_push = '0;
    write_held = 1'b0;
    write_held_cause = CAUSE_NONE;
    for (int m = 0; m < HELD_MARKS; m++) begin
      held_same[m] = held_valid_q[m] && held_pos_q[m] == verify_mark_pos;
      held_hit[m]  = held_valid_q[m] && held_pos_q[m] == write_stage_q.pos;
      held_gone[m] = held_pos_q[m].row < rng_fch_tail_row[held_pos_q[m].plane];
      if (held_hit[m]) begin
        write_held = 1'b1;
        write_held_cause = fault_cause_e'(write_held_cause | held_cause_q[m]);
      end
    end
    for (int m = HELD_MARKS - 1; m >= 0; m--) begin
      if (!held_valid_q[m]) held_push = HELD_MARKS'(1) << m;
    end
    if (!mark_ahead || held_same != '0) held_push = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_valid_q <= '0;
      held_valid_q   <= '0;
    end else if (job_start) begin
      walked_valid_q <= '0;
      held_valid_q   <= '0;
    end else begin
      if (write_leave) walked_valid_q[write_stage_q.pos.plane] <= 1'b1;
      for (int m = 0; m < HELD_MARKS; m++) begin
        if (held_push[m]) held_valid_q[m] <= 1'b1;
        else if (held_gone[m] || (write_leave && held_hit[m])) held_valid_q[m] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_leave) begin
      walked_row_q[write_stage_q.pos.plane] <= write_stage_q.pos.row;
      walked_col_q[write_stage_q.pos.plane] <= write_stage_q.pos.col;
    end
    for (int m = 0; m < HELD_MARKS; m++) begin
      if (held_push[m]) begin
        held_pos_q[m]   <= verify_mark_pos;
        held_cause_q[m] <= verify_mark_cause;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (write_leave && write_stage_q.read) begin
      read_valid_q <= 1'b1;
    end else if (read_leave) begin
      read_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_leave && write_stage_q.read) read_stage_q <= write_stage_q;
  end

  // A mark of the tile written after its in-flight entry goes to the tracker
  // with the fill, so that the fill end keeps it
  assign read_mark_hit = index_mark_valid && read_valid_q && read_stage_q.pos == index_mark_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_marked_q <= 1'b0;
    end else if (write_leave && write_stage_q.read) begin
      read_marked_q <= write_held;
    end else if (read_mark_hit) begin
      read_marked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_leave && write_stage_q.read) begin
      if (write_held) read_mark_cause_q <= write_held_cause;
    end else if (read_mark_hit) begin
      read_mark_cause_q <= index_mark_cause;
    end
  end

  // An abort drops the fill still waiting for a tracker. Its ring entry stays
  // in flight, and every request that waits on it is concealed by the abort.
  assign prefetch_tracker_valid = header_request || (read_valid_q && !job_abort);
  assign read_leave = read_valid_q && (job_abort || (!header_request && tracker_prefetch_ready));

  always_comb begin
    prefetch_tracker_request = '{
        kind: READ_FILL,
        pos: read_stage_q.pos,
        header: read_stage_q.entry.header,
        sector: read_stage_q.entry.sector,
        entry: '0,
        marked: read_marked_q || read_mark_hit,
        mark_cause: read_mark_hit ? index_mark_cause : read_mark_cause_q
    };
    if (header_request) begin
      prefetch_tracker_request.kind = READ_HEADER_ROW;
      prefetch_tracker_request.marked = 1'b0;
      prefetch_tracker_request.pos = '{
          plane: header_plane,
          row: header_next_q[header_plane][ROW_W-1:0],
          col: '0
      };
    end
  end

  // Allocated tiles not yet handed to a tracker
  assign prefetch_retire_busy =
      (item_valid[retire_plane] && item_pos[retire_plane].row <= retire_upto)
      || (write_valid_q && write_stage_q.pos.plane == retire_plane
          && write_stage_q.pos.row <= retire_upto)
      || (read_valid_q && read_stage_q.pos.plane == retire_plane
          && read_stage_q.pos.row <= retire_upto);

  assign prefetch_idle = (pipe_valid_q == '0) && (item_count == '0) && !write_valid_q
      && !read_valid_q && (header_idle == 2'b11) && (done_valid_q == '0);

endmodule
