// Header cache of the reference windows and the small miss header buffer.
// Header rows from the fetch engine land in a direct-mapped RAM of 64 luma
// and 32 chroma row slots, and lookups answer two cycles later with the
// checked header. A beat that arrives with faulted headers sets a pending bit,
// and a scanner rereads pending beats while the lookup port is quiet and logs
// their tiles. Mode invalid tiles are logged on their first lookup instead.

module bdn_header_cache
  import bdn_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // Only the frame size, the reference tag and the depth are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_desc_t      job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           job_start,
    input  logic           fch_hdr_beat_valid,
    input  header_beat_t   fch_hdr_beat,
    input  logic           fch_hdr_lookup_valid,
    input  tile_pos_t      fch_hdr_lookup_pos,
    output logic           hdr_fch_lookup_valid,
    output header_lookup_t hdr_fch_lookup,
    output logic           hdr_job_fault_valid,
    output fault_record_t  hdr_job_fault,
    input  logic           job_hdr_fault_ready,
    output logic           cache_idle
);

  localparam int unsigned BEATS = 8;
  localparam int unsigned HEADERS = 8;
  localparam int unsigned BEAT_INDEX_W = 3;
  localparam int unsigned CACHE_DEPTH = ROW_SLOTS * BEATS;
  localparam int unsigned CACHE_ADDR_W = $clog2(CACHE_DEPTH);
  localparam int unsigned MISS_SLOTS = 4;
  localparam int unsigned MISS_SLOT_W = 2;
  localparam int unsigned LOG_DEPTH = 4;
  localparam int unsigned HEADER_W = $bits(tile_header_t);

  typedef struct packed {
    logic              error;
    fault_cause_e      cause;
    logic [WORD_W-1:0] data;
  } cache_word_t;

  typedef struct packed {
    logic             valid;
    logic             plane;
    logic [ROW_W-1:0] row;
    logic [2:0]       beat;
    cache_word_t      word;
  } miss_entry_t;

  typedef struct packed {
    logic         faulted;
    logic         arrival;
    fault_cause_e cause;
  } check_t;

  // Header checks of the tile format, in the order the model applies them
  function automatic check_t check_header(input tile_header_t header, input logic [TAG_W-1:0] tag,
                                          input logic depth10);
    check_t result;
    logic [SECTORS_W-1:0] raw_sectors;
    logic sectors_ok;
    raw_sectors = depth10 ? SECTORS_W'(6) : SECTORS_W'(5);
    unique case (header.mode)
      MODE_COMPRESSED: sectors_ok = (header.sectors != '0) && (header.sectors <= raw_sectors);
      MODE_RAW: sectors_ok = (header.sectors == raw_sectors);
      MODE_CONSTANT: sectors_ok = (header.sectors == SECTORS_W'(1));
      default: sectors_ok = 1'b0;
    endcase
    if ((^header) || (header.reserved != '0)) begin
      result = '{faulted: 1'b1, arrival: 1'b1, cause: CAUSE_HEADER};
    end else if (header.mode == MODE_INVALID) begin
      result = '{faulted: 1'b1, arrival: 1'b0, cause: CAUSE_HEADER};
    end else if (header.tag != tag) begin
      result = '{faulted: 1'b1, arrival: 1'b1, cause: CAUSE_HEADER_TAG};
    end else if (!sectors_ok) begin
      result = '{faulted: 1'b1, arrival: 1'b1, cause: CAUSE_HEADER};
    end else begin
      result = '{faulted: 1'b0, arrival: 1'b0, cause: CAUSE_NONE};
    end
    return result;
  endfunction

  // Frame limits
  logic [1:0][ROW_W:0] plane_rows;
  logic [HEADERS-1:0] beat_in_frame;

  function automatic logic [SLOT_W-1:0] row_slot(input logic plane, input logic [5:0] row);
    return plane ? SLOT_W'(LUMA_SLOTS) + SLOT_W'(row[4:0]) : SLOT_W'(row);
  endfunction

  // Arrivals
  logic [SLOT_W-1:0] beat_slot;
  cache_word_t beat_word;
  logic [HEADERS-1:0] beat_faults;
  logic beat_new_row;
  logic fill_fire;
  logic miss_fire;

  // Row slots
  logic [ROW_SLOTS-1:0][ROW_W-1:0] slot_row_q;
  logic [ROW_SLOTS-1:0][BEATS-1:0] slot_beats_q;
  logic [ROW_SLOTS-1:0][BEATS-1:0] slot_pending_q;

  // Mode invalid tiles logged or owed, one RAM word per row slot
  localparam int unsigned LOGGED_W = BEATS * HEADERS;
  localparam int unsigned HISTORY = 2;

  typedef struct packed {
    logic [LOGGED_W-1:0] owed;
    logic [LOGGED_W-1:0] logged;
  } logged_word_t;

  logic [ROW_SLOTS-1:0] slot_logged_valid_q;
  logic [ROW_SLOTS-1:0] slot_owed_q;
  logged_word_t logged_read_data;
  logic [HISTORY-1:0] logged_history_valid_q;
  logic [HISTORY-1:0] logged_history_valid_next;
  logic [HISTORY-1:0][SLOT_W-1:0] logged_history_slot_q;
  logged_word_t [HISTORY-1:0] logged_history_word_q;
  logic [SLOT_W-1:0] logged_slot_s2;
  logged_word_t logged_base_s2;
  logged_word_t logged_write_word;
  logic logged_write;
  logic slot_cleared;
  logic drain_found;
  logic [SLOT_W-1:0] drain_slot;
  logic drain_start;
  logic drain_valid_s1;
  logic [SLOT_W-1:0] drain_slot_s1;
  logic drain_valid_s2;
  logic [SLOT_W-1:0] drain_slot_s2;
  logic [COL_W-1:0] drain_col_s2;
  logic lookup_log_s2;
  tile_pos_t invalid_log_pos;
  logic miss_drain_found;
  logic [MISS_SLOT_W-1:0] miss_drain_index;
  logic [BEAT_INDEX_W-1:0] miss_drain_header;
  logic miss_drain_take;

  // Miss header buffer
  miss_entry_t [MISS_SLOTS-1:0] miss_q;
  logic [MISS_SLOTS-1:0] miss_pending_q;
  logic [MISS_SLOTS-1:0][HEADERS-1:0] miss_logged_q;
  logic [MISS_SLOTS-1:0][HEADERS-1:0] miss_owed_q;
  logic [MISS_SLOT_W-1:0] miss_victim_q;
  logic [MISS_SLOTS-1:0] miss_match;
  logic miss_any_match;
  logic [MISS_SLOT_W-1:0] miss_match_index;
  logic [MISS_SLOT_W-1:0] miss_write_index;

  // Cache RAM
  logic ram_read_enable;
  logic [CACHE_ADDR_W-1:0] ram_read_addr;
  cache_word_t ram_read_data;

  // Lookup pipeline
  logic [SLOT_W-1:0] lookup_slot;
  logic lookup_cache_hit;
  logic [MISS_SLOTS-1:0] lookup_miss_match;
  logic lookup_miss_hit;
  cache_word_t lookup_miss_word;
  logic [MISS_SLOT_W-1:0] lookup_miss_index;
  logic lookup_valid_s1;
  tile_pos_t lookup_pos_s1;
  logic [SLOT_W-1:0] lookup_slot_s1;
  logic lookup_cache_hit_s1;
  logic lookup_miss_hit_s1;
  logic [MISS_SLOT_W-1:0] lookup_miss_index_s1;
  cache_word_t lookup_miss_word_s1;
  cache_word_t lookup_word_s1;
  tile_header_t lookup_header_s1;
  check_t lookup_check_s1;
  header_lookup_t lookup_result_s1;
  logic lookup_invalid_s1;
  logic lookup_valid_s2;
  header_lookup_t lookup_result_s2;
  tile_pos_t lookup_pos_s2;
  logic [SLOT_W-1:0] lookup_slot_s2;
  logic lookup_cache_hit_s2;
  logic [MISS_SLOT_W-1:0] lookup_miss_index_s2;
  logic lookup_invalid_s2;
  logic lookup_logged_s2;
  logic lookup_held_s2;
  logic invalid_log_push;
  logic invalid_log_ready;
  logic invalid_log_valid;
  fault_record_t invalid_log_record;
  fault_record_t invalid_log_head;
  logic invalid_log_pop;
  logic [$clog2(LOG_DEPTH+1)-1:0] invalid_log_count;

  // Scanner and serializer
  logic [ROW_SLOTS-1:0] slot_any_pending;
  logic scan_cache_found;
  logic [SLOT_W-1:0] scan_slot;
  logic [BEAT_INDEX_W-1:0] scan_beat;
  logic scan_miss_found;
  logic [MISS_SLOT_W-1:0] scan_miss_index;
  logic scan_free;
  logic scan_cache_read;
  logic scan_miss_take;
  logic scan_valid_s1;
  logic scan_cache_s1;
  logic scan_plane_s1;
  logic [ROW_W-1:0] scan_row_s1;
  logic [BEAT_INDEX_W-1:0] scan_beat_s1;
  cache_word_t scan_miss_word_s1;
  cache_word_t scan_word_s1;
  logic [HEADERS-1:0] scan_faults_s1;
  fault_cause_e [HEADERS-1:0] scan_causes_s1;
  logic serial_valid_q;
  logic serial_plane_q;
  logic [ROW_W-1:0] serial_row_q;
  logic [BEAT_INDEX_W-1:0] serial_beat_q;
  logic [HEADERS-1:0] serial_mask_q;
  fault_cause_e [HEADERS-1:0] serial_causes_q;
  logic [BEAT_INDEX_W-1:0] serial_header;
  logic serial_take;
  fault_record_t serial_record;

  // Fault output
  logic fault_load;
  logic fault_valid_q;
  fault_record_t fault_q;

  assign plane_rows[PLANE_LUMA]   = job_desc.height_rows;
  assign plane_rows[PLANE_CHROMA] = {1'b0, job_desc.height_rows[ROW_W:1]};

  function automatic logic [HEADERS-1:0] headers_in_frame(
      input logic plane, input logic [ROW_W-1:0] row, input logic [BEAT_INDEX_W-1:0] beat,
      input logic [WINDOW_W-1:0] width_tiles, input logic [1:0][ROW_W:0] rows);
    logic [HEADERS-1:0] result;
    for (int header = 0; header < HEADERS; header++) begin
      result[header] = ({1'b0, beat, 3'(header)} < width_tiles) && ({1'b0, row} < rows[plane]);
    end
    return result;
  endfunction

  function automatic logic [HEADERS-1:0] beat_fault_mask(
      input logic error, input logic [WORD_W-1:0] data, input logic [TAG_W-1:0] tag,
      input logic depth10);
    logic [HEADERS-1:0] result;
    for (int header = 0; header < HEADERS; header++) begin
      result[header] = error || check_header(data[HEADER_W*header+:HEADER_W], tag, depth10).arrival;
    end
    return result;
  endfunction

  // Arriving beats
  assign fill_fire = fch_hdr_beat_valid && !fch_hdr_beat.miss;
  assign miss_fire = fch_hdr_beat_valid && fch_hdr_beat.miss;
  assign beat_slot = row_slot(fch_hdr_beat.plane, fch_hdr_beat.row[5:0]);
  assign beat_word.error = fch_hdr_beat.error;
  assign beat_word.cause = fch_hdr_beat.error ? fch_hdr_beat.cause : CAUSE_NONE;
  assign beat_word.data = fch_hdr_beat.data;
  assign beat_in_frame = headers_in_frame(
      fch_hdr_beat.plane, fch_hdr_beat.row, fch_hdr_beat.beat, job_desc.width_tiles, plane_rows
  );
  assign beat_faults = beat_in_frame & beat_fault_mask(
      beat_word.error, beat_word.data, job_desc.reference_tag, job_desc.depth10
  );
  assign beat_new_row = (slot_beats_q[beat_slot] == '0) ||
      (slot_row_q[beat_slot] != fch_hdr_beat.row);

  // Row slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_row_q     <= '0;
      slot_beats_q   <= '0;
      slot_pending_q <= '0;
    end else if (job_start) begin
      slot_beats_q   <= '0;
      slot_pending_q <= '0;
    end else begin
      if (scan_cache_read) slot_pending_q[scan_slot][scan_beat] <= 1'b0;
      if (fill_fire) begin
        if (beat_new_row) begin
          // A new row drops whatever the slot still had to log for the old
          // one. The old row left the window long before, so its faults were
          // logged by then unless job control held the log for that long.
          slot_row_q[beat_slot]     <= fch_hdr_beat.row;
          slot_beats_q[beat_slot]   <= BEATS'(1) << fch_hdr_beat.beat;
          slot_pending_q[beat_slot] <= '0;
        end else begin
          slot_beats_q[beat_slot][fch_hdr_beat.beat] <= 1'b1;
        end
        slot_pending_q[beat_slot][fch_hdr_beat.beat] <= (beat_faults != '0);
      end
    end
  end

  bdn_ram_1r1w #(
      .WIDTH($bits(cache_word_t)),
      .DEPTH(CACHE_DEPTH)
  ) u_headers (
      .clk         (clk),
      .read_enable (ram_read_enable),
      .read_addr   (ram_read_addr),
      .read_data   (ram_read_data),
      .write_enable(fill_fire),
      .write_addr  ({beat_slot, fch_hdr_beat.beat}),
      .write_data  (beat_word)
  );

  // Miss header buffer
  always_comb begin
    miss_any_match   = 1'b0;
    miss_match_index = '0;
    for (int entry = 0; entry < MISS_SLOTS; entry++) begin
      miss_match[entry] = miss_q[entry].valid && (miss_q[entry].plane == fch_hdr_beat.plane) &&
          (miss_q[entry].row == fch_hdr_beat.row) && (miss_q[entry].beat == fch_hdr_beat.beat);
      if (miss_match[entry]) begin
        miss_any_match   = 1'b1;
        miss_match_index = MISS_SLOT_W'(entry);
      end
    end
    miss_write_index = miss_any_match ? miss_match_index : miss_victim_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q         <= '0;
      miss_pending_q <= '0;
      miss_logged_q  <= '0;
      miss_owed_q    <= '0;
      miss_victim_q  <= '0;
    end else if (job_start) begin
      for (int entry = 0; entry < MISS_SLOTS; entry++) miss_q[entry].valid <= 1'b0;
      miss_pending_q <= '0;
      miss_logged_q  <= '0;
      miss_owed_q    <= '0;
      miss_victim_q  <= '0;
    end else begin
      if (scan_miss_take) miss_pending_q[scan_miss_index] <= 1'b0;
      if (miss_drain_take) miss_owed_q[miss_drain_index][miss_drain_header] <= 1'b0;
      if (lookup_log_s2 && !lookup_cache_hit_s2 && lookup_held_s2) begin
        miss_logged_q[lookup_miss_index_s2][lookup_pos_s2.col[2:0]] <= 1'b1;
        if (!invalid_log_ready) begin
          miss_owed_q[lookup_miss_index_s2][lookup_pos_s2.col[2:0]] <= 1'b1;
        end
      end
      if (miss_fire) begin
        miss_q[miss_write_index].valid <= 1'b1;
        miss_q[miss_write_index].plane <= fch_hdr_beat.plane;
        miss_q[miss_write_index].row   <= fch_hdr_beat.row;
        miss_q[miss_write_index].beat  <= fch_hdr_beat.beat;
        miss_q[miss_write_index].word  <= beat_word;
        // A second copy of a beat already held logs only if it differs
        if (!miss_any_match || (miss_q[miss_write_index].word != beat_word)) begin
          miss_pending_q[miss_write_index] <= (beat_faults != '0);
          miss_logged_q[miss_write_index]  <= '0;
          miss_owed_q[miss_write_index]    <= '0;
        end
        if (!miss_any_match) miss_victim_q <= miss_victim_q + 1'b1;
      end
    end
  end

  // Lookup, cycle 0
  assign lookup_slot = row_slot(fch_hdr_lookup_pos.plane, fch_hdr_lookup_pos.row[5:0]);
  assign lookup_cache_hit = slot_beats_q[lookup_slot][fch_hdr_lookup_pos.col[5:3]] &&
      (slot_row_q[lookup_slot] == fch_hdr_lookup_pos.row);

  always_comb begin
    lookup_miss_hit   = 1'b0;
    lookup_miss_index = '0;
    for (int entry = 0; entry < MISS_SLOTS; entry++) begin
      lookup_miss_match[entry] = miss_q[entry].valid &&
          (miss_q[entry].plane == fch_hdr_lookup_pos.plane) &&
          (miss_q[entry].row == fch_hdr_lookup_pos.row) &&
          (miss_q[entry].beat == fch_hdr_lookup_pos.col[5:3]);
      if (lookup_miss_match[entry]) begin
        lookup_miss_hit   = 1'b1;
        lookup_miss_index = MISS_SLOT_W'(entry);
      end
    end
    lookup_miss_word = miss_q[lookup_miss_index].word;
  end

  // The scanner borrows the read port in cycles without a lookup
  assign ram_read_enable = fch_hdr_lookup_valid || scan_cache_read;
  assign ram_read_addr = fch_hdr_lookup_valid ? {lookup_slot, fch_hdr_lookup_pos.col[5:3]} :
      {scan_slot, scan_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1      <= 1'b0;
      lookup_pos_s1        <= '0;
      lookup_slot_s1       <= '0;
      lookup_cache_hit_s1  <= 1'b0;
      lookup_miss_hit_s1   <= 1'b0;
      lookup_miss_index_s1 <= '0;
      lookup_miss_word_s1  <= '0;
    end else begin
      lookup_valid_s1 <= fch_hdr_lookup_valid;
      if (fch_hdr_lookup_valid) begin
        lookup_pos_s1        <= fch_hdr_lookup_pos;
        lookup_slot_s1       <= lookup_slot;
        lookup_cache_hit_s1  <= lookup_cache_hit;
        lookup_miss_hit_s1   <= lookup_miss_hit;
        lookup_miss_index_s1 <= lookup_miss_index;
        lookup_miss_word_s1  <= lookup_miss_word;
      end
    end
  end

  // Lookup, cycle 1
  assign lookup_word_s1 = lookup_cache_hit_s1 ? ram_read_data : lookup_miss_word_s1;
  assign lookup_header_s1 = lookup_word_s1.data[HEADER_W*lookup_pos_s1.col[2:0]+:HEADER_W];
  assign lookup_check_s1 = check_header(lookup_header_s1, job_desc.reference_tag, job_desc.depth10);

  always_comb begin
    lookup_result_s1.header = lookup_header_s1;
    lookup_result_s1.status = LOOKUP_VALID;
    lookup_result_s1.cause  = CAUSE_NONE;
    lookup_invalid_s1       = 1'b0;
    if (!lookup_cache_hit_s1 && !lookup_miss_hit_s1) begin
      lookup_result_s1.status = LOOKUP_ABSENT;
    end else if (lookup_word_s1.error) begin
      lookup_result_s1.status = LOOKUP_FAULTED;
      lookup_result_s1.cause  = lookup_word_s1.cause;
    end else if (lookup_check_s1.faulted) begin
      lookup_result_s1.status = LOOKUP_FAULTED;
      lookup_result_s1.cause  = lookup_check_s1.cause;
      lookup_invalid_s1       = !lookup_check_s1.arrival;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s2      <= 1'b0;
      lookup_result_s2     <= '0;
      lookup_pos_s2        <= '0;
      lookup_slot_s2       <= '0;
      lookup_cache_hit_s2  <= 1'b0;
      lookup_miss_index_s2 <= '0;
      lookup_invalid_s2    <= 1'b0;
    end else begin
      lookup_valid_s2 <= lookup_valid_s1;
      if (lookup_valid_s1) begin
        lookup_result_s2 <= lookup_result_s1;
        lookup_pos_s2 <= lookup_pos_s1;
        lookup_slot_s2 <= lookup_slot_s1;
        lookup_cache_hit_s2 <= lookup_cache_hit_s1;
        lookup_miss_index_s2 <= lookup_miss_index_s1;
        lookup_invalid_s2 <= lookup_invalid_s1 && headers_in_frame(
            lookup_pos_s1.plane,
            lookup_pos_s1.row,
            lookup_pos_s1.col[5:3],
            job_desc.width_tiles,
            plane_rows
        ) [lookup_pos_s1.col[2:0]];
      end
    end
  end

  assign hdr_fch_lookup_valid = lookup_valid_s2;
  assign hdr_fch_lookup = lookup_result_s2;

  // Mode invalid tiles are logged on their first lookup. With the queue full
  // the tile stays unlogged, so a later lookup logs it. A header replaced
  // since the lookup is logged without touching the new one's bit.
  assign lookup_held_s2 = lookup_cache_hit_s2 ?
      (slot_beats_q[lookup_slot_s2][lookup_pos_s2.col[5:3]] &&
       (slot_row_q[lookup_slot_s2] == lookup_pos_s2.row)) :
      (miss_q[lookup_miss_index_s2].valid &&
       (miss_q[lookup_miss_index_s2].plane == lookup_pos_s2.plane) &&
       (miss_q[lookup_miss_index_s2].row == lookup_pos_s2.row) &&
       (miss_q[lookup_miss_index_s2].beat == lookup_pos_s2.col[5:3]));
  assign lookup_logged_s2 = lookup_held_s2 && (lookup_cache_hit_s2 ?
      logged_base_s2.logged[lookup_pos_s2.col] :
      miss_logged_q[lookup_miss_index_s2][lookup_pos_s2.col[2:0]]);
  assign lookup_log_s2 = lookup_valid_s2 && lookup_invalid_s2 && !lookup_logged_s2;

  // Each slot keeps a RAM word of the tiles it has logged and of the tiles it
  // still owes, because the queue was full when they were looked up. Owed
  // tiles are drained through the lookup pipeline in cycles without a lookup.
  // The words are read in cycle 1 and written back in cycle 2, so the last
  // two writes stand in for RAM data that was read before they landed. A slot
  // that takes a new row starts from an empty word.
  assign slot_cleared = fill_fire && beat_new_row;

  always_comb begin
    drain_found = 1'b0;
    drain_slot  = '0;
    for (int slot = ROW_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_owed_q[slot]) begin
        drain_found = 1'b1;
        drain_slot  = SLOT_W'(slot);
      end
    end
  end

  assign drain_start = drain_found && !fch_hdr_lookup_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_s1 <= 1'b0;
      drain_slot_s1  <= '0;
      drain_valid_s2 <= 1'b0;
      drain_slot_s2  <= '0;
    end else begin
      drain_valid_s1 <= drain_start;
      drain_valid_s2 <= drain_valid_s1;
      if (drain_start) drain_slot_s1 <= drain_slot;
      if (drain_valid_s1) drain_slot_s2 <= drain_slot_s1;
    end
  end

  assign logged_slot_s2 = lookup_valid_s2 ? lookup_slot_s2 : drain_slot_s2;

  always_comb begin
    logged_base_s2 = slot_logged_valid_q[logged_slot_s2] ? logged_read_data : '0;
    for (int age = HISTORY - 1; age >= 0; age--) begin
      if (logged_history_valid_q[age] && (logged_history_slot_q[age] == logged_slot_s2)) begin
        logged_base_s2 = logged_history_word_q[age];
      end
    end
  end

  always_comb begin
    drain_col_s2 = '0;
    for (int tile = LOGGED_W - 1; tile >= 0; tile--) begin
      if (logged_base_s2.owed[tile]) drain_col_s2 = COL_W'(tile);
    end
  end

  // One candidate record per cycle: the lookup or drain in cycle 2 first,
  // then a miss buffer entry that owes a tile
  always_comb begin
    logged_write      = 1'b0;
    logged_write_word = logged_base_s2;
    invalid_log_push  = 1'b0;
    invalid_log_pos   = lookup_pos_s2;
    miss_drain_take   = 1'b0;
    if (lookup_log_s2) begin
      invalid_log_push = invalid_log_ready;
      logged_write = lookup_cache_hit_s2 && lookup_held_s2;
      logged_write_word.logged[lookup_pos_s2.col] = 1'b1;
      if (!invalid_log_ready) logged_write_word.owed[lookup_pos_s2.col] = 1'b1;
    end else if (drain_valid_s2 && !lookup_valid_s2) begin
      if (logged_base_s2.owed != '0 && invalid_log_ready) begin
        invalid_log_push = 1'b1;
        logged_write = 1'b1;
        logged_write_word.owed[drain_col_s2] = 1'b0;
      end
      invalid_log_pos.plane = (drain_slot_s2 >= SLOT_W'(LUMA_SLOTS));
      invalid_log_pos.row   = slot_row_q[drain_slot_s2];
      invalid_log_pos.col   = drain_col_s2;
    end else if (miss_drain_found) begin
      invalid_log_push = invalid_log_ready;
      miss_drain_take = invalid_log_ready;
      invalid_log_pos.plane = miss_q[miss_drain_index].plane;
      invalid_log_pos.row = miss_q[miss_drain_index].row;
      invalid_log_pos.col = {miss_q[miss_drain_index].beat, miss_drain_header};
    end
    if (slot_cleared && (beat_slot == logged_slot_s2)) logged_write = 1'b0;
  end

  bdn_ram_1r1w #(
      .WIDTH($bits(logged_word_t)),
      .DEPTH(ROW_SLOTS)
  ) u_logged (
      .clk         (clk),
      .read_enable (lookup_valid_s1 || drain_valid_s1),
      .read_addr   (lookup_valid_s1 ? lookup_slot_s1 : drain_slot_s1),
      .read_data   (logged_read_data),
      .write_enable(logged_write),
      .write_addr  (logged_slot_s2),
      .write_data  (logged_write_word)
  );

  always_comb begin
    logged_history_valid_next = logged_history_valid_q;
    if (slot_cleared) begin
      for (int age = 0; age < HISTORY; age++) begin
        if (logged_history_slot_q[age] == beat_slot) logged_history_valid_next[age] = 1'b0;
      end
    end
    if (logged_write) begin
      logged_history_valid_next = {logged_history_valid_next[HISTORY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_logged_valid_q    <= '0;
      slot_owed_q            <= '0;
      logged_history_valid_q <= '0;
      logged_history_slot_q  <= '0;
      logged_history_word_q  <= '0;
    end else if (job_start) begin
      slot_logged_valid_q    <= '0;
      slot_owed_q            <= '0;
      logged_history_valid_q <= '0;
    end else begin
      if (logged_write) begin
        slot_logged_valid_q[logged_slot_s2] <= 1'b1;
        slot_owed_q[logged_slot_s2]         <= (logged_write_word.owed != '0);
      end
      if (slot_cleared) begin
        slot_logged_valid_q[beat_slot] <= 1'b0;
        slot_owed_q[beat_slot]         <= 1'b0;
      end
      if (logged_write || slot_cleared) logged_history_valid_q <= logged_history_valid_next;
      if (logged_write) begin
        logged_history_slot_q <= {logged_history_slot_q[HISTORY-2:0], logged_slot_s2};
        logged_history_word_q <= {logged_history_word_q[HISTORY-2:0], logged_write_word};
      end
    end
  end

  // Miss buffer entries owe their tiles in flops
  always_comb begin
    miss_drain_found  = 1'b0;
    miss_drain_index  = '0;
    miss_drain_header = '0;
    for (int entry = MISS_SLOTS - 1; entry >= 0; entry--) begin
      if (miss_owed_q[entry] != '0) begin
        miss_drain_found = 1'b1;
        miss_drain_index = MISS_SLOT_W'(entry);
      end
    end
    for (int header = HEADERS - 1; header >= 0; header--) begin
      if (miss_owed_q[miss_drain_index][header]) miss_drain_header = BEAT_INDEX_W'(header);
    end
  end

  always_comb begin
    invalid_log_record           = '0;
    invalid_log_record.cause     = CAUSE_HEADER;
    invalid_log_record.tag       = job_desc.reference_tag;
    invalid_log_record.pos       = invalid_log_pos;
    invalid_log_record.recovered = 1'b0;
  end

  bdn_fifo #(
      .WIDTH($bits(fault_record_t)),
      .DEPTH(LOG_DEPTH)
  ) u_invalid_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(invalid_log_push),
      .push_data (invalid_log_record),
      .push_ready(invalid_log_ready),
      .pop_valid (invalid_log_valid),
      .pop_data  (invalid_log_head),
      .pop_ready (invalid_log_pop),
      .count     (invalid_log_count)
  );

  // Scanner, first pending beat of the cache, then of the miss buffer
  always_comb begin
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      slot_any_pending[slot] = (slot_pending_q[slot] != '0);
    end
    scan_cache_found = 1'b0;
    scan_slot        = '0;
    for (int slot = ROW_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_any_pending[slot]) begin
        scan_cache_found = 1'b1;
        scan_slot        = SLOT_W'(slot);
      end
    end
    scan_beat = '0;
    for (int beat = BEATS - 1; beat >= 0; beat--) begin
      if (slot_pending_q[scan_slot][beat]) scan_beat = BEAT_INDEX_W'(beat);
    end
    scan_miss_found = 1'b0;
    scan_miss_index = '0;
    for (int entry = MISS_SLOTS - 1; entry >= 0; entry--) begin
      if (miss_pending_q[entry]) begin
        scan_miss_found = 1'b1;
        scan_miss_index = MISS_SLOT_W'(entry);
      end
    end
  end

  assign scan_free = !scan_valid_s1 && !serial_valid_q;
  assign scan_cache_read = scan_free && scan_cache_found && !fch_hdr_lookup_valid;
  assign scan_miss_take = scan_free && !scan_cache_read && scan_miss_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s1     <= 1'b0;
      scan_cache_s1     <= 1'b0;
      scan_plane_s1     <= 1'b0;
      scan_row_s1       <= '0;
      scan_beat_s1      <= '0;
      scan_miss_word_s1 <= '0;
    end else begin
      scan_valid_s1 <= scan_cache_read || scan_miss_take;
      if (scan_cache_read) begin
        scan_cache_s1 <= 1'b1;
        scan_plane_s1 <= (scan_slot >= SLOT_W'(LUMA_SLOTS));
        scan_row_s1   <= slot_row_q[scan_slot];
        scan_beat_s1  <= scan_beat;
      end else if (scan_miss_take) begin
        scan_cache_s1     <= 1'b0;
        scan_plane_s1     <= miss_q[scan_miss_index].plane;
        scan_row_s1       <= miss_q[scan_miss_index].row;
        scan_beat_s1      <= miss_q[scan_miss_index].beat;
        scan_miss_word_s1 <= miss_q[scan_miss_index].word;
      end
    end
  end

  // Faults of the scanned beat
  assign scan_word_s1 = scan_cache_s1 ? ram_read_data : scan_miss_word_s1;

  always_comb begin
    scan_faults_s1 = headers_in_frame(scan_plane_s1, scan_row_s1, scan_beat_s1,
                                      job_desc.width_tiles, plane_rows) & beat_fault_mask(
        scan_word_s1.error, scan_word_s1.data, job_desc.reference_tag, job_desc.depth10);
    for (int header = 0; header < HEADERS; header++) begin
      scan_causes_s1[header] = scan_word_s1.error ? scan_word_s1.cause :
          check_header(scan_word_s1.data[HEADER_W*header+:HEADER_W], job_desc.reference_tag,
                       job_desc.depth10).cause;
    end
  end

  // One tile per cycle out of the scanned beat
  always_comb begin
    serial_header = '0;
    for (int header = HEADERS - 1; header >= 0; header--) begin
      if (serial_mask_q[header]) serial_header = BEAT_INDEX_W'(header);
    end
    serial_record           = '0;
    serial_record.cause     = serial_causes_q[serial_header];
    serial_record.tag       = job_desc.reference_tag;
    serial_record.pos.plane = serial_plane_q;
    serial_record.pos.row   = serial_row_q;
    serial_record.pos.col   = {serial_beat_q, serial_header};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_valid_q  <= 1'b0;
      serial_plane_q  <= 1'b0;
      serial_row_q    <= '0;
      serial_beat_q   <= '0;
      serial_mask_q   <= '0;
      serial_causes_q <= '0;
    end else begin
      if (scan_valid_s1 && (scan_faults_s1 != '0)) begin
        serial_valid_q  <= 1'b1;
        serial_plane_q  <= scan_plane_s1;
        serial_row_q    <= scan_row_s1;
        serial_beat_q   <= scan_beat_s1;
        serial_mask_q   <= scan_faults_s1;
        serial_causes_q <= scan_causes_s1;
      end else if (serial_take) begin
        serial_mask_q[serial_header] <= 1'b0;
        if (serial_mask_q == (HEADERS'(1) << serial_header)) serial_valid_q <= 1'b0;
      end
    end
  end

  // Fault output, lookups first
  assign fault_load = !fault_valid_q || job_hdr_fault_ready;
  assign invalid_log_pop = fault_load && invalid_log_valid;
  assign serial_take = fault_load && !invalid_log_valid && serial_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      fault_q       <= '0;
    end else if (fault_load) begin
      fault_valid_q <= invalid_log_valid || serial_valid_q;
      fault_q       <= invalid_log_valid ? invalid_log_head : serial_record;
    end
  end

  assign hdr_job_fault_valid = fault_valid_q;
  assign hdr_job_fault = fault_q;

  assign cache_idle = !lookup_valid_s1 && !lookup_valid_s2 && (invalid_log_count == '0) &&
      (slot_owed_q == '0) && (miss_owed_q == '0) && !drain_valid_s1 && !drain_valid_s2 &&
      (slot_pending_q == '0) && (miss_pending_q == '0) && !scan_valid_s1 && !serial_valid_q &&
      !fault_valid_q;

endmodule
