// Miss header lines under lookup contention: tracker, miss buffer and header cache

`timescale 1ns / 1ps

module bdn_miss_lines_tb;
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;

  localparam logic [TAG_W-1:0] REF_TAG = 8'h5a;
  localparam int LATENCY = 40;
  localparam int SLOW_TILES = 12;
  localparam int FAST_TILES = 4;
  localparam int FRESH_TILES = 4;
  localparam int ROUNDS = 6;
  localparam int WATCHDOG = 200_000;

  typedef struct {
    logic [DRAM_ID_W-1:0] id;
    logic [DRAM_ADDR_W-1:0] addr;
    int len;
    longint due;
    bit held;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  // Job
  job_desc_t job_desc;
  logic job_start = 1'b0;

  // Miss buffer ports
  logic miss_request_valid = 1'b0;
  logic [QUEUE_W-1:0] miss_request_slot = '0;
  tile_pos_t miss_request_pos = '0;
  logic miss_assign_valid;
  logic [QUEUE_W-1:0] miss_assign_slot;
  logic [MISS_W-1:0] miss_assign_entry;
  logic miss_assign_none;
  logic [MISS_W-1:0] miss_query_entry = '0;
  miss_status_t miss_query_status;
  logic [2:0] miss_release_valid = '0;
  logic [2:0][MISS_W-1:0] miss_release_entry = '0;
  logic [DECOMPRESSORS-1:0] miss_stream_room;
  logic [DECOMPRESSORS-1:0] fch_dcp_word_valid;
  load_word_t [DECOMPRESSORS-1:0] fch_dcp_word;
  logic miss_lookup_valid;
  tile_pos_t miss_lookup_pos;
  logic hdr_fch_lookup_valid;
  header_lookup_t hdr_fch_lookup;
  logic miss_tracker_valid;
  read_request_t miss_tracker_request;
  logic tracker_miss_ready;
  logic tracker_event_fire;
  read_event_t tracker_event;
  logic miss_idle;

  // Tracker ports
  logic tracker_prefetch_ready;
  logic tracker_verify_ready;
  logic [DRAM_ID_W-1:0] m_axi_arid;
  logic [DRAM_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b1;
  logic [DRAM_ID_W-1:0] m_axi_rid = '0;
  logic [AXI_DATA_W-1:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  fetch_event_t tracker_read_event;
  logic fch_hdr_beat_valid;
  header_beat_t fch_hdr_beat;
  logic fch_rng_fill_valid;
  fill_word_t fch_rng_fill_word;
  logic tracker_fault_valid;
  fault_record_t tracker_fault;
  logic tracker_stale;
  logic tracker_retire_busy;
  logic tracker_idle;

  // Header cache ports
  logic hdr_job_fault_valid;
  fault_record_t hdr_job_fault;
  logic cache_idle;

  bdn_fetch_tracker u_tracker (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_desc                (job_desc),
      .job_abort_issue         (1'b0),
      .prefetch_tracker_valid  (1'b0),
      .prefetch_tracker_request('0),
      .tracker_prefetch_ready  (tracker_prefetch_ready),
      .miss_tracker_valid      (miss_tracker_valid),
      .miss_tracker_request    (miss_tracker_request),
      .tracker_miss_ready      (tracker_miss_ready),
      .verify_tracker_valid    (1'b0),
      .verify_tracker_request  ('0),
      .tracker_verify_ready    (tracker_verify_ready),
      .index_mark_valid        (1'b0),
      .index_mark_pos          ('0),
      .index_mark_cause        (CAUSE_NONE),
      .m_axi_arid              (m_axi_arid),
      .m_axi_araddr            (m_axi_araddr),
      .m_axi_arlen             (m_axi_arlen),
      .m_axi_arsize            (m_axi_arsize),
      .m_axi_arburst           (m_axi_arburst),
      .m_axi_arvalid           (m_axi_arvalid),
      .m_axi_arready           (m_axi_arready),
      .m_axi_rid               (m_axi_rid),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready),
      .tracker_read_event      (tracker_read_event),
      .tracker_event_fire      (tracker_event_fire),
      .tracker_event           (tracker_event),
      .fch_hdr_beat_valid      (fch_hdr_beat_valid),
      .fch_hdr_beat            (fch_hdr_beat),
      .fch_rng_fill_valid      (fch_rng_fill_valid),
      .fch_rng_fill_word       (fch_rng_fill_word),
      .rng_fch_fill_ready      (1'b1),
      .fch_job_fault_valid     (tracker_fault_valid),
      .fch_job_fault           (tracker_fault),
      .job_fch_fault_ready     (1'b1),
      .fch_job_stale           (tracker_stale),
      .retire_plane            (1'b0),
      .retire_upto             ('0),
      .tracker_retire_busy     (tracker_retire_busy),
      .tracker_idle            (tracker_idle)
  );

  bdn_fetch_miss u_miss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .job_abort           (1'b0),
      .miss_request_valid  (miss_request_valid),
      .miss_request_slot   (miss_request_slot),
      .miss_request_pos    (miss_request_pos),
      .miss_assign_valid   (miss_assign_valid),
      .miss_assign_slot    (miss_assign_slot),
      .miss_assign_entry   (miss_assign_entry),
      .miss_assign_none    (miss_assign_none),
      .miss_query_entry    (miss_query_entry),
      .miss_query_status   (miss_query_status),
      .miss_release_valid  (miss_release_valid),
      .miss_release_entry  (miss_release_entry),
      .miss_stream_valid   (1'b0),
      .miss_stream_target  (1'b0),
      .miss_stream_request ('0),
      .miss_stream_room    (miss_stream_room),
      .fch_dcp_word_valid  (fch_dcp_word_valid),
      .fch_dcp_word        (fch_dcp_word),
      .miss_lookup_valid   (miss_lookup_valid),
      .miss_lookup_pos     (miss_lookup_pos),
      .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
      .hdr_fch_lookup      (hdr_fch_lookup),
      .miss_tracker_valid  (miss_tracker_valid),
      .miss_tracker_request(miss_tracker_request),
      .tracker_miss_ready  (tracker_miss_ready),
      .tracker_event_fire  (tracker_event_fire),
      .tracker_event       (tracker_event),
      .miss_idle           (miss_idle)
  );

  bdn_header_cache u_cache (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .fch_hdr_beat_valid  (fch_hdr_beat_valid),
      .fch_hdr_beat        (fch_hdr_beat),
      .fch_hdr_lookup_valid(miss_lookup_valid),
      .fch_hdr_lookup_pos  (miss_lookup_pos),
      .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
      .hdr_fch_lookup      (hdr_fch_lookup),
      .hdr_job_fault_valid (hdr_job_fault_valid),
      .hdr_job_fault       (hdr_job_fault),
      .job_hdr_fault_ready (1'b1),
      .cache_idle          (cache_idle)
  );

  function automatic void fail(string text);
    $display("ERROR %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic tile_header_t make_header(int row, int col);
    tile_header_t header;
    header = '0;
    header.mode = MODE_COMPRESSED;
    header.sectors = SECTORS_W'(1 + (row + col) % 2);
    header.tag = REF_TAG;
    header.parity = header_parity(header);
    return header;
  endfunction

  // Tiles. The slow ones stand alone on their header lines, and their line
  // reads are held until the bench lets them go in one burst. Fresh tiles
  // lie on lines of their own in rows 200 and below.
  tile_pos_t tiles[$];
  bit tile_done[$];
  int tile_entry[$];
  int fresh_sent = 0;

  function automatic tile_pos_t slow_tile(int index);
    return '{plane: 1'b0, row: ROW_W'(100 + index), col: '0};
  endfunction

  function automatic tile_pos_t fresh_tile(int index);
    return '{plane: 1'b0, row: ROW_W'(200 + index / 8), col: COL_W'(8 * (index % 8) + 3)};
  endfunction

  function automatic tile_pos_t shared_tile(int line, int col);
    return '{plane: 1'b1, row: ROW_W'(150 + line), col: COL_W'(16 + col)};
  endfunction

  function automatic tile_pos_t late_tile(int gap, int index);
    return '{plane: 1'b1, row: ROW_W'(100 + gap), col: COL_W'(40 + index)};
  endfunction

  function automatic bit slow_line(logic [DRAM_ADDR_W-1:0] addr);
    logic [DRAM_ADDR_W-1:0] base;
    int row;
    base = {job_desc.reference_header_base[0], 12'h000};
    if (addr < base || addr >= base + 40'h1_0000) return 1'b0;
    row = int'(addr[15:7]);
    return row >= 100 + FAST_TILES && row < 100 + FAST_TILES + SLOW_TILES;
  endfunction

  // Requests into the miss buffer
  tile_pos_t push_queue[$];
  int slot_tile[32];
  int next_slot = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    miss_request_valid <= 1'b0;
    if (rst_n && push_queue.size() != 0) begin
      int index;
      index = tiles.size();
      tiles.push_back(push_queue.pop_front());
      tile_done.push_back(1'b0);
      tile_entry.push_back(-1);
      slot_tile[next_slot] = index;
      miss_request_valid <= 1'b1;
      miss_request_slot  <= QUEUE_W'(next_slot);
      miss_request_pos   <= tiles[index];
      next_slot = (next_slot + 1) % 32;
    end
  end

  // Entries owed a release, and the release of each tile once its entry is
  // ready or failed
  int refs_owed[MISS_ENTRIES];
  int entry_tile[MISS_ENTRIES];
  int poll = 0;

  always @(posedge clk) begin
    bit assigned_now;
    miss_release_valid <= '0;
    assigned_now = 1'b0;
    if (rst_n && miss_assign_valid) begin
      if (miss_assign_none) begin
        fail("request assigned no entry");
      end else begin
        refs_owed[miss_assign_entry]++;
        entry_tile[miss_assign_entry] = slot_tile[miss_assign_slot];
        tile_entry[slot_tile[miss_assign_slot]] = int'(miss_assign_entry);
        assigned_now = (int'(miss_assign_entry) == poll);
      end
    end
    if (rst_n && !assigned_now && refs_owed[poll] > 0
        && (miss_query_status.ready || miss_query_status.failed)) begin
      if (miss_query_status.failed) begin
        fail($sformatf("entry %0d failed with cause %0d", poll, miss_query_status.cause));
      end else if (miss_query_status.header != make_header(
                       tiles[entry_tile[poll]].row, tiles[entry_tile[poll]].col
                   )) begin
        fail($sformatf("entry %0d holds a wrong header", poll));
      end
      refs_owed[poll]--;
      tile_done[entry_tile[poll]] = 1'b1;
      miss_release_valid[0] <= 1'b1;
      miss_release_entry[0] <= MISS_W'(poll);
    end
    poll = (poll + 1) % MISS_ENTRIES;
    miss_query_entry <= MISS_W'(poll);
  end

  // DRAM. Reads are answered after LATENCY cycles in the order they fall
  // due, a beat a cycle, except the held line reads.
  read_t reads[$];
  int line_reads[logic [DRAM_ADDR_W-1:0]];
  bit hold_slow = 1'b1;
  longint last_ar = 0;
  int sending = -1;
  int sent_beats = 0;

  function automatic int held_count();
    int count = 0;
    foreach (reads[r]) if (reads[r].held) count++;
    return count;
  endfunction

  function automatic void release_held();
    foreach (reads[r]) begin
      if (reads[r].held) begin
        reads[r].held = 1'b0;
        reads[r].due  = cycle;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      read_t read;
      read.id = m_axi_arid;
      read.addr = m_axi_araddr;
      read.len = int'(m_axi_arlen);
      read.due = cycle + LATENCY;
      read.held = hold_slow && slow_line(m_axi_araddr);
      reads.push_back(read);
      last_ar = cycle;
      if (m_axi_arlen == 8'd0) begin
        if (!line_reads.exists(m_axi_araddr)) line_reads[m_axi_araddr] = 0;
        line_reads[m_axi_araddr]++;
      end
    end

    if (!m_axi_rvalid || m_axi_rready) begin
      m_axi_rvalid <= 1'b0;
      if (sending < 0) begin
        foreach (reads[r]) begin
          if (!reads[r].held && reads[r].due <= cycle) begin
            sending = r;
            sent_beats = 0;
            break;
          end
        end
      end
      if (sending >= 0) begin
        read_t read;
        logic [DRAM_ADDR_W-1:0] offset;
        read = reads[sending];
        offset = read.addr - {job_desc.reference_header_base[0], 12'h000};
        if (read.addr >= {job_desc.reference_header_base[1], 12'h000}) begin
          offset = read.addr - {job_desc.reference_header_base[1], 12'h000};
        end
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= read.id;
        m_axi_rresp <= AXI_RESP_OKAY;
        m_axi_rlast <= (sent_beats == read.len);
        if (read.len == 0) begin
          for (int h = 0; h < 8; h++) begin
            m_axi_rdata[16*h+:16] <= make_header(int'(offset[15:7]), 8 * int'(offset[6:4]) + h);
          end
        end else begin
          m_axi_rdata <= {read.addr, 32'(sent_beats), 56'h5eed};
        end
        if (sent_beats == read.len) begin
          reads.delete(sending);
          sending = -1;
        end else begin
          sent_beats++;
        end
      end
    end
  end

  // How the line beats were taken: by entries waiting on another entry's
  // read, and by lookups in flight at each stage
  int follower_takes = 0;
  int lookup_takes[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n && u_miss.line_fire) begin
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        if (u_miss.line_take[e] && u_miss.state_q[e] == u_miss.MISS_HEADER_WAIT
            && u_miss.owner_q[e] != MISS_W'(e)) begin
          follower_takes++;
        end
      end
      for (int stage = 0; stage < 2; stage++) if (u_miss.line_in_lookup[stage]) lookup_takes[stage]++;
    end
  end

  task automatic wait_done(int first, int last);
    longint start = cycle;
    for (int t = first; t < last; t++) begin
      while (!tile_done[t]) begin
        @(posedge clk);
        if (cycle - start > WATCHDOG) begin
          fail($sformatf("tile %0d/%0d never became ready", tiles[t].row, tiles[t].col));
          return;
        end
      end
    end
  endtask

  // Stimulus. Sixteen misses on distinct lines take every entry. The lines
  // of entries 4 to 15 are held, and once entries 0 to 3 are free again the
  // held beats are let go back to back while fresh misses take the low
  // entries, whose lookups go first. A line beat that arrives while its
  // entry waits behind those lookups must still serve that entry.
  int rounds = 0;
  int fresh_first = 0;

  initial begin
    job_desc = '0;
    job_desc.depth10 = 1'b1;
    job_desc.width_tiles = WINDOW_W'(64);
    job_desc.height_rows = (ROW_W + 1)'(400);
    job_desc.reference_tag = REF_TAG;
    job_desc.reference_header_base[0] = BASE_W'(28'h0010);
    job_desc.reference_header_base[1] = BASE_W'(28'h0020);
    job_desc.reference_data_base[0] = BASE_W'(28'h1000);
    job_desc.reference_data_base[1] = BASE_W'(28'h2000);
    job_desc.read_timeout = TIMEOUT_W'(20000);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat (4) @(posedge clk);

    for (int t = 0; t < FAST_TILES + SLOW_TILES; t++) push_queue.push_back(slow_tile(t));
    while (tiles.size() < FAST_TILES + SLOW_TILES) @(posedge clk);
    wait_done(0, FAST_TILES);

    while (rounds < ROUNDS && errors == 0) begin
      longint start;
      start = cycle;
      while (cycle - last_ar < 60 && cycle - start < WATCHDOG) @(posedge clk);
      if (held_count() == 0) break;
      $display("round %0d: %0d held line reads let go", rounds, held_count());
      release_held();
      repeat (4) @(posedge clk);
      fresh_first = tiles.size();
      for (int f = 0; f < FRESH_TILES; f++) push_queue.push_back(fresh_tile(fresh_sent++));
      while (tiles.size() < fresh_first + FRESH_TILES) @(posedge clk);
      wait_done(fresh_first, fresh_first + FRESH_TILES);
      rounds++;
    end

    hold_slow = 1'b0;
    release_held();
    wait_done(0, tiles.size());

    // Eight tiles of one line back to back, on four lines
    begin
      int first;
      first = tiles.size();
      for (int col = 0; col < 8; col++) begin
        for (int line = 0; line < 4; line++) push_queue.push_back(shared_tile(line, col));
      end
      while (tiles.size() < first + 32) @(posedge clk);
      wait_done(first, first + 32);
    end

    // A second tile of a line whose read is out, looked up from a few cycles
    // before the line's beat is written to a few cycles after
    for (int gap = LATENCY - 4; gap < LATENCY + 14; gap++) begin
      int first;
      first = tiles.size();
      push_queue.push_back(late_tile(gap, 0));
      repeat (gap) @(posedge clk);
      push_queue.push_back(late_tile(gap, 1));
      while (tiles.size() < first + 2) @(posedge clk);
      wait_done(first, first + 2);
    end
    repeat (100) @(posedge clk);

    // Every tile stands alone on its line and is read once
    begin
      int most = 0;
      foreach (line_reads[addr]) begin
        if (line_reads[addr] > most) most = line_reads[addr];
        if (line_reads[addr] > 1) begin
          fail($sformatf("header line %h read %0d times", addr, line_reads[addr]));
        end
      end
      $display("lines: %0d tiles, %0d rounds, %0d lines read, at most %0d reads of one line",
               tiles.size(), rounds, line_reads.num(), most);
      $display("line beats taken by %0d waiting entries and by %0d and %0d lookups in flight",
               follower_takes, lookup_takes[0], lookup_takes[1]);
      if (follower_takes == 0 || lookup_takes[0] == 0 || lookup_takes[1] == 0) begin
        fail("a way of taking a line beat was never reached");
      end
    end
    if (!miss_idle || !tracker_idle) fail("miss buffer or tracker not idle at the end");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
