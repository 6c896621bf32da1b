// Miss buffer. Sixteen entries each take a missed tile through its header
// lookup, a header line read when the header is not cached, and the record
// read, and then hold the record for every request that shares the tile.
// An entry whose line is already being read for another entry waits for that
// read, and every waiting entry takes its header straight from the line's
// beat, so each miss reads its line at most once. A reference count frees
// the entry, and a released entry keeps its record until it is reused, so a
// later read of the same tile still finds it.

module bdn_fetch_miss
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    // Only the reference tag and the depth are used
    /* verilator lint_off UNUSEDSIGNAL */
    input job_desc_t job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      job_start,
    input logic      job_abort,

    // Misses from the dispatch queue
    input  logic                                   miss_request_valid,
    input  logic         [QUEUE_W-1:0]             miss_request_slot,
    input  tile_pos_t                              miss_request_pos,
    output logic                                   miss_assign_valid,
    output logic         [QUEUE_W-1:0]             miss_assign_slot,
    output logic         [ MISS_W-1:0]             miss_assign_entry,
    output logic                                   miss_assign_none,
    input  logic         [ MISS_W-1:0]             miss_query_entry,
    output miss_status_t                           miss_query_status,
    input  logic         [        2:0]             miss_release_valid,
    input  logic         [        2:0][MISS_W-1:0] miss_release_entry,

    // Record streams into the decompressors
    input  logic                                miss_stream_valid,
    input  logic                                miss_stream_target,
    input  stream_request_t                     miss_stream_request,
    output logic            [DECOMPRESSORS-1:0] miss_stream_room,
    output logic            [DECOMPRESSORS-1:0] fch_dcp_word_valid,
    output load_word_t      [DECOMPRESSORS-1:0] fch_dcp_word,

    // Header lookups, ahead of the prefetcher
    output logic           miss_lookup_valid,
    output tile_pos_t      miss_lookup_pos,
    /* verilator lint_off UNUSEDSIGNAL */  // the result is timed by the lookup pipe
    input  logic           hdr_fch_lookup_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  header_lookup_t hdr_fch_lookup,

    // Reads
    output logic          miss_tracker_valid,
    output read_request_t miss_tracker_request,
    input  logic          tracker_miss_ready,
    input  logic          tracker_event_fire,
    /* verilator lint_off UNUSEDSIGNAL */  // miss reads only
    input  read_event_t   tracker_event,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic miss_idle
);

  localparam int unsigned REFS_W = QUEUE_W + 1;
  localparam int unsigned RAM_ADDR_W = $clog2(MISS_ENTRIES * QUADS);
  localparam int unsigned STREAM_DEPTH = 4;
  localparam int unsigned STREAM_COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned REQUEST_W = QUEUE_W + $bits(tile_pos_t);
  localparam int unsigned HEADERS = 8;
  localparam int unsigned HEADER_W = $bits(tile_header_t);
  localparam int unsigned LINE_W = 1 + ROW_W + 3;

  // One header line of eight tiles
  typedef logic [LINE_W-1:0] line_t;

  function automatic line_t line_of(input tile_pos_t pos);
    return {pos.plane, pos.row, pos.col[5:3]};
  endfunction

  typedef enum logic [2:0] {
    MISS_FREE        = 3'd0,
    MISS_LOOKUP      = 3'd1,
    MISS_HEADER_READ = 3'd2,
    MISS_HEADER_WAIT = 3'd3,
    MISS_DATA_READ   = 3'd4,
    MISS_DATA_WAIT   = 3'd5,
    MISS_READY       = 3'd6,
    MISS_FAILED      = 3'd7
  } miss_state_e;

  miss_state_e [MISS_ENTRIES-1:0] state_q;
  logic [MISS_ENTRIES-1:0] pending_q;
  tile_pos_t [MISS_ENTRIES-1:0] pos_q;
  tile_header_t [MISS_ENTRIES-1:0] header_q;
  fault_cause_e [MISS_ENTRIES-1:0] cause_q;
  logic [MISS_ENTRIES-1:0][REFS_W-1:0] refs_q;
  logic [MISS_ENTRIES-1:0][MISS_W-1:0] owner_q;
  logic [MISS_ENTRIES-1:0] beat_held_q;
  logic [MISS_ENTRIES-1:0] row_failed_q;
  logic [MISS_ENTRIES-1:0] beat_bad_q;

  // Request queue
  logic request_valid;
  logic [REQUEST_W-1:0] request_data;
  logic [QUEUE_W-1:0] request_slot;
  tile_pos_t request_pos;
  logic request_pop;
  logic [QUEUE_W:0] request_count;

  logic [MISS_ENTRIES-1:0] match;
  logic [MISS_ENTRIES-1:0] reusable;
  logic match_found;
  logic [MISS_W-1:0] match_entry;
  logic alloc_found;
  logic [MISS_W-1:0] alloc_entry;
  logic share;
  logic allocate;

  // Lookup scheduling
  logic lookup_found;
  logic [MISS_W-1:0] lookup_entry;
  logic lookup_issue;
  logic [1:0] lookup_pipe_valid_q;
  logic [1:0][MISS_W-1:0] lookup_pipe_entry_q;
  line_t [1:0] lookup_pipe_line_q;

  // Line reads shared by entries
  logic [MISS_ENTRIES-1:0] line_match;
  logic line_shared;
  logic [MISS_W-1:0] line_owner;

  // Read scheduling
  logic read_found;
  logic [MISS_W-1:0] read_entry;
  logic read_fire;
  logic data_event;

  // Line beats
  logic line_fire;
  line_t line_arrived;
  header_check_t [HEADERS-1:0] line_checks;
  logic [1:0] line_in_lookup;
  logic [MISS_ENTRIES-1:0] line_take;
  logic [MISS_ENTRIES-1:0] line_hold;
  logic [MISS_ENTRIES-1:0] line_late;
  logic row_fail;
  line_t row_fail_line;

  // Streams
  logic [DECOMPRESSORS-1:0] stream_valid;
  stream_request_t [DECOMPRESSORS-1:0] stream_head;
  logic [DECOMPRESSORS-1:0] stream_pop;
  logic [DECOMPRESSORS-1:0][STREAM_COUNT_W-1:0] stream_count;
  logic [DECOMPRESSORS-1:0][1:0] stream_quad_q;
  logic stream_turn_q;
  logic stream_pick;
  logic stream_read;
  logic [1:0] stream_last_quad;
  logic word_valid_q;
  logic word_target_q;
  logic [1:0] word_quad_q;
  logic word_last_q;
  logic [QUAD_WORDS-1:0][WORD_W-1:0] word_data;
  logic [RAM_ADDR_W-1:0] read_addr;
  logic [RAM_ADDR_W-1:0] write_addr;

  // Incoming misses
  bdn_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_request_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(miss_request_valid),
      .push_data ({miss_request_slot, miss_request_pos}),
      /* verilator lint_off PINCONNECTEMPTY */  // credits leave room
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_valid (request_valid),
      .pop_data  (request_data),
      .pop_ready (request_pop),
      .count     (request_count)
  );

  assign {request_slot, request_pos} = request_data;

  // Share a live entry of the same tile, or take a free one
  always_comb begin
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      match[e] = (state_q[e] != MISS_FREE) && (pos_q[e] == request_pos)
          && !(state_q[e] == MISS_FAILED && refs_q[e] == '0);
      reusable[e] = (state_q[e] == MISS_READY) && (refs_q[e] == '0);
    end
    match_found = 1'b0;
    match_entry = '0;
    alloc_found = 1'b0;
    alloc_entry = '0;
    for (int e = MISS_ENTRIES - 1; e >= 0; e--) begin
      if (match[e]) begin
        match_found = 1'b1;
        match_entry = MISS_W'(e);
      end
      if (reusable[e]) begin
        alloc_found = 1'b1;
        alloc_entry = MISS_W'(e);
      end
    end
    for (int e = MISS_ENTRIES - 1; e >= 0; e--) begin
      if (state_q[e] == MISS_FREE) begin
        alloc_found = 1'b1;
        alloc_entry = MISS_W'(e);
      end
    end
  end

  assign share = request_valid && !job_abort && match_found;
  assign allocate = request_valid && !job_abort && !match_found && alloc_found;
  assign request_pop = request_valid && (job_abort || match_found || alloc_found);

  assign miss_assign_valid = request_pop;
  assign miss_assign_slot = request_slot;
  assign miss_assign_entry = match_found ? match_entry : alloc_entry;
  assign miss_assign_none = job_abort;

  always_comb begin
    miss_query_status.ready  = state_q[miss_query_entry] == MISS_READY;
    miss_query_status.failed = state_q[miss_query_entry] == MISS_FAILED;
    miss_query_status.cause  = cause_q[miss_query_entry];
    miss_query_status.header = header_q[miss_query_entry];
  end

  // Lookups take the header port ahead of the prefetcher
  always_comb begin
    lookup_found = 1'b0;
    lookup_entry = '0;
    for (int e = MISS_ENTRIES - 1; e >= 0; e--) begin
      if (state_q[e] == MISS_LOOKUP && !pending_q[e] && !job_abort) begin
        lookup_found = 1'b1;
        lookup_entry = MISS_W'(e);
      end
    end
  end

  // No lookup goes out in the cycle a line beat is written, because it would
  // not see the beat and would read the line again once the beat's entries
  // have taken it.
  assign lookup_issue = lookup_found && !line_fire;
  assign miss_lookup_valid = lookup_issue;
  assign miss_lookup_pos = pos_q[lookup_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pipe_valid_q <= '0;
      lookup_pipe_entry_q <= '0;
      lookup_pipe_line_q  <= '0;
    end else begin
      lookup_pipe_valid_q <= {lookup_pipe_valid_q[0], lookup_issue};
      lookup_pipe_entry_q <= {lookup_pipe_entry_q[0], lookup_entry};
      lookup_pipe_line_q  <= {lookup_pipe_line_q[0], line_of(miss_lookup_pos)};
    end
  end

  // A header that is not cached joins a read of its line already asked for
  always_comb begin
    line_shared = 1'b0;
    line_owner  = '0;
    for (int e = MISS_ENTRIES - 1; e >= 0; e--) begin
      line_match[e] = (state_q[e] == MISS_HEADER_READ || state_q[e] == MISS_HEADER_WAIT)
          && (line_of(pos_q[e]) == lookup_pipe_line_q[1]);
      if (line_match[e]) begin
        line_shared = 1'b1;
        line_owner  = owner_q[e];
      end
    end
  end

  // Header beat and record reads
  always_comb begin
    read_found = 1'b0;
    read_entry = '0;
    for (int e = MISS_ENTRIES - 1; e >= 0; e--) begin
      if (state_q[e] == MISS_HEADER_READ || state_q[e] == MISS_DATA_READ) begin
        read_found = 1'b1;
        read_entry = MISS_W'(e);
      end
    end
  end

  assign miss_tracker_valid = read_found && !job_abort;
  assign miss_tracker_request = '{
          kind: (state_q[read_entry] == MISS_HEADER_READ) ? READ_MISS_HEADER : READ_MISS_DATA,
          pos: pos_q[read_entry],
          header: header_q[read_entry],
          sector: '0,
          entry: read_entry,
          marked: 1'b0,
          mark_cause: CAUSE_NONE
      };
  assign read_fire = read_found && tracker_miss_ready;

  // Line beats. The beat serves the entries that wait on its read and the
  // lookups still in flight for its line, which were issued before the beat
  // was written.
  assign line_fire = tracker_event_fire && tracker_event.last
      && tracker_event.kind == READ_MISS_HEADER;
  assign line_arrived = line_of(tracker_event.pos);

  // A failed beat of a header row read fails its line for every entry that
  // has no header yet, as a lookup after the failure would
  assign row_fail = tracker_event_fire && tracker_event.kind == READ_HEADER_ROW
      && tracker_event.beat_error;
  assign row_fail_line = {tracker_event.pos.plane, tracker_event.pos.row, tracker_event.beat[2:0]};

  always_comb begin
    for (int header = 0; header < HEADERS; header++) begin
      line_checks[header] = header_check(tracker_event.data[HEADER_W*header+:HEADER_W],
                                         job_desc.reference_tag, job_desc.depth10);
    end
    for (int stage = 0; stage < 2; stage++) begin
      line_in_lookup[stage] = lookup_pipe_valid_q[stage]
          && lookup_pipe_line_q[stage] == line_arrived;
    end
    // A lookup in flight keeps the beat only if its own result is absent,
    // because the header cache may know the row as failed by then
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      line_hold[e] = line_fire && line_in_lookup[0] && lookup_pipe_entry_q[0] == MISS_W'(e);
      line_late[e] = line_fire && line_in_lookup[1] && lookup_pipe_entry_q[1] == MISS_W'(e);
      line_take[e] = line_fire && state_q[e] == MISS_HEADER_WAIT
          && owner_q[e] == tracker_event.entry;
    end
  end

  assign data_event = tracker_event_fire && tracker_event.kind == READ_MISS_DATA;

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= '{default: MISS_FREE};
      pending_q    <= '0;
      pos_q        <= '0;
      header_q     <= '0;
      cause_q      <= '{default: CAUSE_NONE};
      refs_q       <= '0;
      owner_q      <= '0;
      beat_held_q  <= '0;
      beat_bad_q   <= '0;
      row_failed_q <= '0;
    end else if (job_start) begin
      state_q   <= '{default: MISS_FREE};
      pending_q <= '0;
      refs_q    <= '0;
      beat_held_q <= '0;
    end else begin
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        logic [REFS_W-1:0] refs;
        refs = refs_q[e];
        for (int r = 0; r < 3; r++) begin
          if (miss_release_valid[r] && miss_release_entry[r] == MISS_W'(e)) refs = refs - 1'b1;
        end
        if ((share && match_entry == MISS_W'(e)) || (allocate && alloc_entry == MISS_W'(e))) begin
          refs = refs + 1'b1;
        end
        refs_q[e] <= refs;

        if (allocate && alloc_entry == MISS_W'(e)) begin
          row_failed_q[e] <= 1'b0;
        end else if (row_fail && line_of(
                pos_q[e]
            ) == row_fail_line && (state_q[e] == MISS_LOOKUP || state_q[e] == MISS_HEADER_READ ||
                                   state_q[e] == MISS_HEADER_WAIT)) begin
          row_failed_q[e] <= 1'b1;
        end

        if (allocate && alloc_entry == MISS_W'(e)) begin
          state_q[e] <= MISS_LOOKUP;
          pos_q[e]   <= request_pos;
          cause_q[e] <= CAUSE_NONE;
        end else if (state_q[e] == MISS_FAILED && refs_q[e] == '0) begin
          state_q[e] <= MISS_FREE;
        end

        if (lookup_issue && lookup_entry == MISS_W'(e)) pending_q[e] <= 1'b1;

        // Lookup result. An absent header falls back to a line beat that the
        // lookup saw go by, and only then to a line read.
        if (lookup_pipe_valid_q[1] && lookup_pipe_entry_q[1] == MISS_W'(e)) begin
          pending_q[e]   <= 1'b0;
          beat_held_q[e] <= 1'b0;
          if (state_q[e] == MISS_LOOKUP) begin
            unique case (hdr_fch_lookup.status)
              LOOKUP_VALID: begin
                state_q[e]  <= MISS_DATA_READ;
                header_q[e] <= hdr_fch_lookup.header;
              end
              LOOKUP_FAULTED: begin
                state_q[e] <= MISS_FAILED;
                cause_q[e] <= hdr_fch_lookup.cause;
              end
              default: begin
                if (beat_held_q[e]) begin
                  state_q[e] <= beat_bad_q[e] ? MISS_FAILED : MISS_DATA_READ;
                end else begin
                  state_q[e] <= line_shared ? MISS_HEADER_WAIT : MISS_HEADER_READ;
                  owner_q[e] <= line_shared ? line_owner : MISS_W'(e);
                end
              end
            endcase
          end
        end

        if (read_fire && read_entry == MISS_W'(e)) begin
          state_q[e] <= (state_q[e] == MISS_HEADER_READ) ? MISS_HEADER_WAIT : MISS_DATA_WAIT;
        end

        // Header straight from the line beat, checked as a lookup would. A
        // lookup one stage from its result keeps the beat until the result.
        if (line_take[e] || line_hold[e]
            || (line_late[e] && state_q[e] == MISS_LOOKUP && hdr_fch_lookup.status != LOOKUP_VALID
                && hdr_fch_lookup.status != LOOKUP_FAULTED)) begin
          logic [2:0] index;
          logic bad;
          index = pos_q[e].col[2:0];
          bad   = tracker_event.beat_error || row_failed_q[e] || line_checks[index].faulted;
          if (tracker_event.beat_error) cause_q[e] <= tracker_event.cause;
          else if (row_failed_q[e]) cause_q[e] <= CAUSE_HEADER_READ;
          else if (line_checks[index].faulted) cause_q[e] <= line_checks[index].cause;
          else header_q[e] <= tracker_event.data[HEADER_W*index+:HEADER_W];
          if (line_hold[e]) begin
            beat_held_q[e] <= 1'b1;
            beat_bad_q[e]  <= bad;
          end else begin
            state_q[e] <= bad ? MISS_FAILED : MISS_DATA_READ;
          end
        end

        if (data_event && tracker_event.last && tracker_event.entry == MISS_W'(e)) begin
          state_q[e] <= tracker_event.failed ? MISS_FAILED : MISS_READY;
          cause_q[e] <= tracker_event.cause;
        end

        // An abort fails every entry that still needs a read or a lookup,
        // and every entry that waits on another entry's line read. Its
        // requests are concealed with SLVERR by the dispatch queue, and reads
        // already issued are left to end.
        if (job_abort && ((state_q[e] == MISS_LOOKUP && !pending_q[e])
            || state_q[e] == MISS_HEADER_READ || state_q[e] == MISS_DATA_READ
            || (state_q[e] == MISS_HEADER_WAIT && owner_q[e] != MISS_W'(e)))) begin
          state_q[e] <= MISS_FAILED;
        end
      end
    end
  end

  // Record storage, one RAM per word of a quad, three quads per entry
  assign read_addr = {1'b0, stream_head[stream_pick].entry, 1'b0}
      + RAM_ADDR_W'(stream_head[stream_pick].entry) + RAM_ADDR_W'(stream_quad_q[stream_pick]);
  assign write_addr = {1'b0, tracker_event.entry, 1'b0} + RAM_ADDR_W'(tracker_event.entry)
      + RAM_ADDR_W'(tracker_event.beat[3:2]);

  for (genvar lane = 0; lane < QUAD_WORDS; lane++) begin : g_lane
    bdn_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(MISS_ENTRIES * QUADS)
    ) u_ram (
        .clk         (clk),
        .read_enable (stream_read),
        .read_addr   (read_addr),
        .read_data   (word_data[lane]),
        .write_enable(data_event && tracker_event.has_data && tracker_event.beat[1:0] == 2'(lane)),
        .write_addr  (write_addr),
        .write_data  (tracker_event.data)
    );
  end

  // Streams, one quad per cycle shared by both decompressors
  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_stream
    bdn_fifo #(
        .WIDTH($bits(stream_request_t)),
        .DEPTH(STREAM_DEPTH)
    ) u_stream_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(miss_stream_valid && miss_stream_target == 1'(d)),
        .push_data (miss_stream_request),
        /* verilator lint_off PINCONNECTEMPTY */  // credits leave room
        .push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop_valid (stream_valid[d]),
        .pop_data  (stream_head[d]),
        .pop_ready (stream_pop[d]),
        .count     (stream_count[d])
    );

    assign miss_stream_room[d] = stream_count[d] < STREAM_COUNT_W'(STREAM_DEPTH - 1);
  end

  assign stream_pick = (stream_valid == 2'b11) ? stream_turn_q : !stream_valid[0];
  assign stream_read = stream_valid != '0;
  assign stream_last_quad = 2'((stream_head[stream_pick].sectors + 1'b1) >> 1) - 2'd1;

  always_comb begin
    stream_pop = '0;
    if (stream_read && stream_quad_q[stream_pick] == stream_last_quad)
      stream_pop[stream_pick] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_quad_q <= '0;
      stream_turn_q <= 1'b0;
      word_valid_q  <= 1'b0;
      word_target_q <= 1'b0;
      word_quad_q   <= '0;
      word_last_q   <= 1'b0;
    end else begin
      if (stream_read) begin
        stream_quad_q[stream_pick] <= stream_pop[stream_pick] ? 2'd0 : stream_quad_q[stream_pick] + 1'b1;
        stream_turn_q <= !stream_pick;
      end
      word_valid_q  <= stream_read;
      word_target_q <= stream_pick;
      word_quad_q   <= stream_quad_q[stream_pick];
      word_last_q   <= stream_pop[stream_pick];
    end
  end

  always_comb begin
    for (int d = 0; d < DECOMPRESSORS; d++) begin
      fch_dcp_word_valid[d] = word_valid_q && word_target_q == 1'(d);
      fch_dcp_word[d] = '{
          last: word_last_q,
          index: word_quad_q,
          ecc_double: '0,
          data: word_data
      };
    end
  end

  always_comb begin
    miss_idle = (request_count == '0) && (stream_count == '0) && !word_valid_q
        && (lookup_pipe_valid_q == '0);
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      if (state_q[e] != MISS_FREE && state_q[e] != MISS_READY && state_q[e] != MISS_FAILED) begin
        miss_idle = 1'b0;
      end
    end
  end


endmodule
