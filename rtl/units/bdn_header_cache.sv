// Header cache of the reference windows, the small miss header buffer and the
// fault table. Header rows from the fetch engine land in a direct-mapped RAM
// of 64 luma and 32 chroma row slots, and lookups answer two cycles later
// with the checked header. Faults found in an arriving beat are merged into a
// table that has one word per tile row of the frame, and rows that owe
// records are read out one at a time and logged tile by tile. A tile is
// logged once per job with its first cause, whatever later replaces its slot
// or miss entry.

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
  localparam int unsigned MISS_SLOTS = 4;
  localparam int unsigned MISS_SLOT_W = 2;
  localparam int unsigned HEADER_W = $bits(tile_header_t);
  localparam int unsigned TABLE_ROWS = LUMA_ROWS_MAX + LUMA_ROWS_MAX / 2;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_ROWS);
  localparam int unsigned GROUP_ROWS = 32;
  localparam int unsigned GROUPS = TABLE_ROWS / GROUP_ROWS;
  localparam int unsigned MEMBER_W = $clog2(GROUP_ROWS);
  localparam int unsigned GROUP_W = TABLE_ADDR_W - MEMBER_W;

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
    fault_cause_e cause;
  } check_t;

  typedef enum logic [1:0] {
    CODE_NONE   = 2'd0,
    CODE_HEADER = 2'd1,
    CODE_TAG    = 2'd2,
    CODE_READ   = 2'd3
  } fault_code_e;

  // One tile row of the fault table. A tile's code is its first cause in
  // the job and stays set once its record has left, so it is never logged
  // twice.
  typedef struct packed {
    logic [FRAME_COLS-1:0]        owed;
    fault_code_e [FRAME_COLS-1:0] code;
  } table_word_t;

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
      result = '{faulted: 1'b1, cause: CAUSE_HEADER};
    end else if (header.mode == MODE_INVALID) begin
      result = '{faulted: 1'b1, cause: CAUSE_HEADER};
    end else if (header.tag != tag) begin
      result = '{faulted: 1'b1, cause: CAUSE_HEADER_TAG};
    end else if (!sectors_ok) begin
      result = '{faulted: 1'b1, cause: CAUSE_HEADER};
    end else begin
      result = '{faulted: 1'b0, cause: CAUSE_NONE};
    end
    return result;
  endfunction

  function automatic logic [SLOT_W-1:0] row_slot(input logic plane, input logic [5:0] row);
    return plane ? SLOT_W'(LUMA_SLOTS) + SLOT_W'(row[4:0]) : SLOT_W'(row);
  endfunction

  // Luma rows take the first 512 table words and chroma rows the next 256
  function automatic logic [TABLE_ADDR_W-1:0] table_row(input logic plane,
                                                        input logic [ROW_W-1:0] row);
    return plane ? {2'b10, row[7:0]} : {1'b0, row};
  endfunction

  // Frame limits
  logic [1:0][ROW_W:0] plane_rows;
  logic [FRAME_COLS-1:0] frame_cols;
  logic beat_row_in_frame;
  logic [HEADERS-1:0] beat_in_frame;

  // Arrivals
  logic [SLOT_W-1:0] beat_slot;
  cache_word_t beat_word;
  logic beat_new_row;
  logic fill_fire;
  logic miss_fire;
  fault_code_e [HEADERS-1:0] beat_codes;
  logic beat_row_failed;
  logic event_load;

  // Row slots
  logic [ROW_SLOTS-1:0][ROW_W-1:0] slot_row_q;
  logic [ROW_SLOTS-1:0][BEATS-1:0] slot_beats_q;
  logic [ROW_SLOTS-1:0] slot_failed_q;

  // Miss header buffer
  miss_entry_t [MISS_SLOTS-1:0] miss_q;
  logic [MISS_SLOT_W-1:0] miss_victim_q;
  logic [MISS_SLOTS-1:0] miss_match;
  logic miss_any_match;
  logic [MISS_SLOT_W-1:0] miss_match_index;
  logic [MISS_SLOT_W-1:0] miss_write_index;

  // Cache RAM
  cache_word_t ram_read_data;

  // Lookup pipeline
  logic [SLOT_W-1:0] lookup_slot;
  logic lookup_cache_hit;
  logic [MISS_SLOTS-1:0] lookup_miss_match;
  logic lookup_miss_hit;
  cache_word_t lookup_miss_word;
  logic [MISS_SLOT_W-1:0] lookup_miss_index;
  logic lookup_valid_s1;
  logic [BEAT_INDEX_W-1:0] lookup_header_index_s1;
  logic lookup_cache_hit_s1;
  logic lookup_failed_s1;
  logic lookup_miss_hit_s1;
  cache_word_t lookup_miss_word_s1;
  cache_word_t lookup_word_s1;
  tile_header_t lookup_header_s1;
  check_t lookup_check_s1;
  header_lookup_t lookup_result_s1;
  logic lookup_valid_s2;
  header_lookup_t lookup_result_s2;

  // Fault events
  logic event_valid_q;
  logic [TABLE_ADDR_W-1:0] event_row_q;
  logic [BEAT_INDEX_W-1:0] event_beat_q;
  fault_code_e [HEADERS-1:0] event_codes_q;
  logic event_row_failed_q;

  // Fault table
  logic [TABLE_ROWS-1:0] row_valid_q;
  logic [TABLE_ROWS-1:0] row_owed_q;
  logic take_issue;
  logic table_read_enable;
  logic [TABLE_ADDR_W-1:0] table_read_addr;
  table_word_t table_read_data;
  logic op_valid_s1;
  logic op_take_s1;
  logic [TABLE_ADDR_W-1:0] op_row_s1;
  logic [BEAT_INDEX_W-1:0] op_beat_s1;
  fault_code_e [HEADERS-1:0] op_codes_s1;
  logic op_row_failed_s1;
  fault_code_e [FRAME_COLS-1:0] op_update_s1;
  table_word_t table_base_s1;
  table_word_t table_write_word;
  logic last_valid_q;
  logic [TABLE_ADDR_W-1:0] last_row_q;
  table_word_t last_word_q;

  // Owed row scan
  logic [GROUPS-1:0] group_owed;
  logic [GROUP_W-1:0] scan_group;
  logic [GROUP_ROWS-1:0] scan_group_rows;
  logic [MEMBER_W-1:0] scan_member;
  logic scan_found;
  logic [TABLE_ADDR_W-1:0] scan_row;
  logic scan_found_q;
  logic [TABLE_ADDR_W-1:0] scan_row_q;

  // Serializer
  logic [FRAME_COLS-1:0] serial_owed_q;
  fault_code_e [FRAME_COLS-1:0] serial_code_q;
  logic [TABLE_ADDR_W-1:0] serial_row_q;
  logic serial_valid;
  logic [COL_W-1:0] serial_col;
  logic serial_take;
  logic serial_last;
  logic serial_free_next;
  fault_record_t serial_record;

  // Fault output
  logic fault_load;
  logic fault_valid_q;
  fault_record_t fault_q;

  assign plane_rows[PLANE_LUMA]   = job_desc.height_rows;
  assign plane_rows[PLANE_CHROMA] = {1'b0, job_desc.height_rows[ROW_W:1]};

  always_comb begin
    for (int col = 0; col < FRAME_COLS; col++) begin
      frame_cols[col] = ({1'b0, COL_W'(col)} < job_desc.width_tiles);
    end
  end

  // Arriving beats
  assign fill_fire = fch_hdr_beat_valid && !fch_hdr_beat.miss;
  assign miss_fire = fch_hdr_beat_valid && fch_hdr_beat.miss;
  assign beat_slot = row_slot(fch_hdr_beat.plane, fch_hdr_beat.row[5:0]);
  assign beat_word.error = fch_hdr_beat.error;
  assign beat_word.cause = fch_hdr_beat.error ? fch_hdr_beat.cause : CAUSE_NONE;
  assign beat_word.data = fch_hdr_beat.data;
  assign beat_row_in_frame = ({1'b0, fch_hdr_beat.row} < plane_rows[fch_hdr_beat.plane]);
  assign beat_in_frame = {HEADERS{beat_row_in_frame}} & frame_cols[fch_hdr_beat.beat*HEADERS+:HEADERS];
  assign beat_new_row = (slot_beats_q[beat_slot] == '0) ||
      (slot_row_q[beat_slot] != fch_hdr_beat.row);

  // Faults of the arriving beat. A row read that fails marks its whole row.
  always_comb begin
    for (int header = 0; header < HEADERS; header++) begin
      check_t check;
      check = check_header(fch_hdr_beat.data[HEADER_W*header+:HEADER_W], job_desc.reference_tag,
                           job_desc.depth10);
      beat_codes[header] = CODE_NONE;
      if (beat_in_frame[header]) begin
        if (fch_hdr_beat.error) beat_codes[header] = CODE_READ;
        else if (check.cause == CAUSE_HEADER_TAG) beat_codes[header] = CODE_TAG;
        else if (check.faulted) beat_codes[header] = CODE_HEADER;
      end
    end
  end

  assign beat_row_failed = fill_fire && fch_hdr_beat.error && beat_row_in_frame;
  assign event_load = fch_hdr_beat_valid && ((beat_codes != '0) || beat_row_failed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q      <= 1'b0;
      event_row_q        <= '0;
      event_beat_q       <= '0;
      event_codes_q      <= '0;
      event_row_failed_q <= 1'b0;
    end else begin
      event_valid_q <= event_load;
      if (event_load) begin
        event_row_q        <= table_row(fch_hdr_beat.plane, fch_hdr_beat.row);
        event_beat_q       <= fch_hdr_beat.beat;
        event_codes_q      <= beat_codes;
        event_row_failed_q <= beat_row_failed;
      end
    end
  end

  // Row slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_row_q    <= '0;
      slot_beats_q  <= '0;
      slot_failed_q <= '0;
    end else if (job_start) begin
      slot_beats_q  <= '0;
      slot_failed_q <= '0;
    end else if (fill_fire) begin
      if (beat_new_row) begin
        slot_row_q[beat_slot]    <= fch_hdr_beat.row;
        slot_beats_q[beat_slot]  <= BEATS'(1) << fch_hdr_beat.beat;
        slot_failed_q[beat_slot] <= fch_hdr_beat.error;
      end else begin
        slot_beats_q[beat_slot][fch_hdr_beat.beat] <= 1'b1;
        if (fch_hdr_beat.error) slot_failed_q[beat_slot] <= 1'b1;
      end
    end
  end

  bdn_ram_1r1w #(
      .WIDTH($bits(cache_word_t)),
      .DEPTH(CACHE_DEPTH)
  ) u_headers (
      .clk         (clk),
      .read_enable (fch_hdr_lookup_valid),
      .read_addr   ({lookup_slot, fch_hdr_lookup_pos.col[5:3]}),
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
      miss_q        <= '0;
      miss_victim_q <= '0;
    end else if (job_start) begin
      for (int entry = 0; entry < MISS_SLOTS; entry++) miss_q[entry].valid <= 1'b0;
      miss_victim_q <= '0;
    end else if (miss_fire) begin
      miss_q[miss_write_index].valid <= 1'b1;
      miss_q[miss_write_index].plane <= fch_hdr_beat.plane;
      miss_q[miss_write_index].row   <= fch_hdr_beat.row;
      miss_q[miss_write_index].beat  <= fch_hdr_beat.beat;
      miss_q[miss_write_index].word  <= beat_word;
      if (!miss_any_match) miss_victim_q <= miss_victim_q + 1'b1;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1        <= 1'b0;
      lookup_header_index_s1 <= '0;
      lookup_cache_hit_s1    <= 1'b0;
      lookup_failed_s1       <= 1'b0;
      lookup_miss_hit_s1     <= 1'b0;
      lookup_miss_word_s1    <= '0;
    end else begin
      lookup_valid_s1 <= fch_hdr_lookup_valid;
      if (fch_hdr_lookup_valid) begin
        lookup_header_index_s1 <= fch_hdr_lookup_pos.col[2:0];
        lookup_cache_hit_s1 <= lookup_cache_hit;
        lookup_failed_s1    <= slot_failed_q[lookup_slot];
        lookup_miss_hit_s1  <= lookup_miss_hit;
        lookup_miss_word_s1 <= lookup_miss_word;
      end
    end
  end

  // Lookup, cycle 1
  assign lookup_word_s1 = lookup_cache_hit_s1 ? ram_read_data : lookup_miss_word_s1;
  assign lookup_header_s1 = lookup_word_s1.data[HEADER_W*lookup_header_index_s1+:HEADER_W];
  assign lookup_check_s1 = check_header(lookup_header_s1, job_desc.reference_tag, job_desc.depth10);

  always_comb begin
    lookup_result_s1.header = lookup_header_s1;
    lookup_result_s1.status = LOOKUP_VALID;
    lookup_result_s1.cause  = CAUSE_NONE;
    if (!lookup_cache_hit_s1 && !lookup_miss_hit_s1) begin
      lookup_result_s1.status = LOOKUP_ABSENT;
    end else if (lookup_word_s1.error) begin
      lookup_result_s1.status = LOOKUP_FAULTED;
      lookup_result_s1.cause  = lookup_word_s1.cause;
    end else if (lookup_cache_hit_s1 && lookup_failed_s1) begin
      lookup_result_s1.status = LOOKUP_FAULTED;
      lookup_result_s1.cause  = CAUSE_HEADER_READ;
    end else if (lookup_check_s1.faulted) begin
      lookup_result_s1.status = LOOKUP_FAULTED;
      lookup_result_s1.cause  = lookup_check_s1.cause;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s2  <= 1'b0;
      lookup_result_s2 <= '0;
    end else begin
      lookup_valid_s2 <= lookup_valid_s1;
      if (lookup_valid_s1) lookup_result_s2 <= lookup_result_s1;
    end
  end

  assign hdr_fch_lookup_valid = lookup_valid_s2;
  assign hdr_fch_lookup = lookup_result_s2;

  // Table port, cycle 0. Events take every cycle they need, and a row that
  // owes records is taken out in the other cycles.
  assign take_issue = !event_valid_q && scan_found_q && row_owed_q[scan_row_q] &&
      !(op_valid_s1 && op_take_s1) && serial_free_next;
  assign table_read_enable = event_valid_q || take_issue;
  assign table_read_addr = event_valid_q ? event_row_q : scan_row_q;

  bdn_ram_1r1w #(
      .WIDTH($bits(table_word_t)),
      .DEPTH(TABLE_ROWS)
  ) u_table (
      .clk         (clk),
      .read_enable (table_read_enable),
      .read_addr   (table_read_addr),
      .read_data   (table_read_data),
      .write_enable(op_valid_s1),
      .write_addr  (op_row_s1),
      .write_data  (table_write_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1      <= 1'b0;
      op_take_s1       <= 1'b0;
      op_row_s1        <= '0;
      op_beat_s1       <= '0;
      op_codes_s1      <= '0;
      op_row_failed_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= table_read_enable;
      if (table_read_enable) begin
        op_take_s1       <= !event_valid_q;
        op_row_s1        <= table_read_addr;
        op_beat_s1       <= event_beat_q;
        op_codes_s1      <= event_codes_q;
        op_row_failed_s1 <= event_row_failed_q;
      end
    end
  end

  // Table port, cycle 1. The RAM returns old data for the word written in
  // the cycle of the read, so the last write stands in for it. Words not
  // written since the job started read as empty.
  always_comb begin
    for (int col = 0; col < FRAME_COLS; col++) begin
      op_update_s1[col] = CODE_NONE;
      if (op_row_failed_s1 && frame_cols[col]) op_update_s1[col] = CODE_READ;
      if (col / HEADERS == int'(op_beat_s1) && op_codes_s1[col%HEADERS] != CODE_NONE) begin
        op_update_s1[col] = op_codes_s1[col%HEADERS];
      end
    end
  end

  always_comb begin
    if (last_valid_q && (last_row_q == op_row_s1)) table_base_s1 = last_word_q;
    else if (row_valid_q[op_row_s1]) table_base_s1 = table_read_data;
    else table_base_s1 = '0;
    table_write_word = table_base_s1;
    if (op_take_s1) begin
      table_write_word.owed = '0;
    end else begin
      for (int col = 0; col < FRAME_COLS; col++) begin
        if (table_base_s1.code[col] == CODE_NONE && op_update_s1[col] != CODE_NONE) begin
          table_write_word.code[col] = op_update_s1[col];
          table_write_word.owed[col] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q  <= '0;
      row_owed_q   <= '0;
      last_valid_q <= 1'b0;
      last_row_q   <= '0;
      last_word_q  <= '0;
    end else if (job_start) begin
      row_valid_q  <= '0;
      row_owed_q   <= '0;
      last_valid_q <= 1'b0;
    end else if (op_valid_s1) begin
      row_valid_q[op_row_s1] <= 1'b1;
      row_owed_q[op_row_s1]  <= (table_write_word.owed != '0);
      last_valid_q           <= 1'b1;
      last_row_q             <= op_row_s1;
      last_word_q            <= table_write_word;
    end
  end

  // First owed row, in groups of 32 rows
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_owed[group] = (row_owed_q[group*GROUP_ROWS+:GROUP_ROWS] != '0);
    end
    scan_found = (group_owed != '0);
    scan_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_owed[group]) scan_group = GROUP_W'(group);
    end
    scan_group_rows = row_owed_q[scan_group*GROUP_ROWS+:GROUP_ROWS];
    scan_member = '0;
    for (int row = GROUP_ROWS - 1; row >= 0; row--) begin
      if (scan_group_rows[row]) scan_member = MEMBER_W'(row);
    end
    scan_row = {scan_group, scan_member};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_found_q <= 1'b0;
      scan_row_q   <= '0;
    end else begin
      scan_found_q <= scan_found;
      scan_row_q   <= scan_row;
    end
  end

  // Serializer, one tile per cycle out of the row taken
  always_comb begin
    serial_col = '0;
    for (int col = FRAME_COLS - 1; col >= 0; col--) begin
      if (serial_owed_q[col]) serial_col = COL_W'(col);
    end
  end

  assign serial_valid = (serial_owed_q != '0);
  assign serial_last = (serial_owed_q == (FRAME_COLS'(1) << serial_col));
  assign serial_free_next = !serial_valid || (serial_take && serial_last);

  always_comb begin
    serial_record = '0;
    serial_record.tag = job_desc.reference_tag;
    serial_record.pos.plane = serial_row_q[TABLE_ADDR_W-1];
    serial_record.pos.row   = serial_row_q[TABLE_ADDR_W-1] ? {1'b0, serial_row_q[7:0]} :
        serial_row_q[ROW_W-1:0];
    serial_record.pos.col = serial_col;
    unique case (serial_code_q[serial_col])
      CODE_TAG:  serial_record.cause = CAUSE_HEADER_TAG;
      CODE_READ: serial_record.cause = CAUSE_HEADER_READ;
      default:   serial_record.cause = CAUSE_HEADER;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_owed_q <= '0;
      serial_code_q <= '0;
      serial_row_q  <= '0;
    end else if (op_valid_s1 && op_take_s1) begin
      serial_owed_q <= table_base_s1.owed;
      serial_code_q <= table_base_s1.code;
      serial_row_q  <= op_row_s1;
    end else if (serial_take) begin
      serial_owed_q[serial_col] <= 1'b0;
    end
  end

  // Fault output
  assign fault_load  = !fault_valid_q || job_hdr_fault_ready;
  assign serial_take = fault_load && serial_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      fault_q       <= '0;
    end else if (fault_load) begin
      fault_valid_q <= serial_valid;
      fault_q       <= serial_record;
    end
  end

  assign hdr_job_fault_valid = fault_valid_q;
  assign hdr_job_fault = fault_q;

  assign cache_idle = !lookup_valid_s1 && !lookup_valid_s2 && !event_valid_q && !op_valid_s1 &&
      (row_owed_q == '0) && !serial_valid && !fault_valid_q;

endmodule
