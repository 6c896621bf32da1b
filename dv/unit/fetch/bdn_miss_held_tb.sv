// Miss lookup in flight when another miss's header line beat arrives

`timescale 1ns / 1ps

module bdn_miss_held_tb;
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;

  localparam logic [TAG_W-1:0] REF_TAG = 8'h5a;
  localparam int LATENCY = 20;
  localparam int GAPS = 12;
  localparam int WATCHDOG = 5000;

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

  job_desc_t job_desc;
  logic job_start = 1'b0;

  // Miss buffer ports
  logic miss_request_valid = 1'b0;
  logic [QUEUE_W-1:0] miss_request_slot = '0;
  tile_pos_t miss_request_pos = '0;
  logic [MISS_W-1:0] miss_query_entry = '0;
  logic miss_assign_valid;
  logic [QUEUE_W-1:0] miss_assign_slot;
  logic [MISS_W-1:0] miss_assign_entry;
  logic miss_assign_none;
  miss_status_t miss_query_status;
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

  // Tracker ports, no header row reads
  logic prefetch_tracker_valid = 1'b0;
  read_request_t prefetch_tracker_request = '0;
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

  logic hdr_job_fault_valid;
  fault_record_t hdr_job_fault;
  logic cache_idle;

  bdn_fetch_tracker u_tracker (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_desc                (job_desc),
      .job_abort_issue         (1'b0),
      .prefetch_tracker_valid  (prefetch_tracker_valid),
      .prefetch_tracker_request(prefetch_tracker_request),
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
      .miss_release_valid  ('0),
      .miss_release_entry  ('0),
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

  // +line=good sends a clean line, +line=error answers the line read with
  // SLVERR and +line=tag gives tile 1 of the line another reference tag
  typedef enum int {
    LINE_GOOD,
    LINE_ERROR,
    LINE_TAG
  } line_kind_e;

  function automatic string line_plusarg();
    string text;
    if (!$value$plusargs("line=%s", text)) return "good";
    return text;
  endfunction

  string line_name = line_plusarg();
  line_kind_e line_kind;

  initial begin
    if (line_name == "good") line_kind = LINE_GOOD;
    else if (line_name == "error") line_kind = LINE_ERROR;
    else if (line_name == "tag") line_kind = LINE_TAG;
    else $fatal(1, "unknown +line=%s", line_name);
  end

  function automatic tile_header_t make_header(int row, int col);
    tile_header_t header;
    header = '0;
    header.mode = MODE_COMPRESSED;
    header.sectors = SECTORS_W'(1 + (row + col) % 2);
    header.tag = (line_kind == LINE_TAG && col == 1) ? ~REF_TAG : REF_TAG;
    header.parity = header_parity(header);
    return header;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // DRAM. Line reads wait until the bench lets them go, record reads answer
  // after LATENCY cycles.
  read_t reads[$];
  int sending = -1;
  int sent_beats = 0;

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      read_t read;
      read.id   = m_axi_arid;
      read.addr = m_axi_araddr;
      read.len  = int'(m_axi_arlen);
      read.due  = cycle + LATENCY;
      read.held = read.len == 0;
      reads.push_back(read);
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
        read   = reads[sending];
        offset = read.addr - {job_desc.reference_header_base[0], 12'h000};
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= read.id;
        m_axi_rresp <= (read.len == 0 && line_kind == LINE_ERROR) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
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

  function automatic void let_go();
    foreach (reads[r]) begin
      if (reads[r].held) begin
        reads[r].held = 1'b0;
        reads[r].due  = cycle;
      end
    end
  endfunction

  // Requests and their entries
  int next_slot = 0;
  int slot_entry[32];

  task automatic push(tile_pos_t pos, output int slot);
    slot = next_slot;
    slot_entry[slot] = -1;
    miss_request_valid <= 1'b1;
    miss_request_slot  <= QUEUE_W'(slot);
    miss_request_pos   <= pos;
    next_slot = (next_slot + 1) % 32;
    @(posedge clk);
    miss_request_valid <= 1'b0;
  endtask

  task automatic wait_entry(int slot);
    longint start = cycle;
    while (slot_entry[slot] < 0 && cycle - start < WATCHDOG) @(posedge clk);
    if (slot_entry[slot] < 0) fail("request never took an entry");
  endtask

  // How the second tile got its header: from the beat held by its lookup in
  // flight and used on an absent result, from the beat one stage later, from
  // the beat while it waited on the first tile's read, or from the cache
  typedef enum int {
    PATH_NONE,
    PATH_HELD,
    PATH_LATE,
    PATH_WAIT,
    PATH_CACHE
  } path_e;

  int watch_slot = -1;
  path_e second_path;
  bit second_holds;

  always @(posedge clk) begin
    int entry;
    if (rst_n && miss_assign_valid) slot_entry[miss_assign_slot] = int'(miss_assign_entry);

    entry = (watch_slot >= 0) ? slot_entry[watch_slot] : -1;
    if (rst_n && entry >= 0) begin
      if (u_miss.line_hold[entry]) second_holds = 1'b1;
      if (u_miss.line_take[entry]) second_path = PATH_WAIT;
      if (u_miss.lookup_pipe_valid_q[1] && int'(u_miss.lookup_pipe_entry_q[1]) == entry) begin
        if (hdr_fch_lookup.status != LOOKUP_ABSENT) second_path = PATH_CACHE;
        else if (u_miss.beat_held_q[entry]) second_path = PATH_HELD;
        else if (u_miss.line_late[entry]) second_path = PATH_LATE;
      end
    end
  end

  function automatic string path_text(path_e path);
    case (path)
      PATH_HELD: return "held by its lookup in flight";
      PATH_LATE: return "taken at its lookup result";
      PATH_WAIT: return "taken while waiting on the first read";
      PATH_CACHE: return "found by its lookup in the cache";
      default: return "never seen";
    endcase
  endfunction

  task automatic check_entry(int entry, string name, bit failed, fault_cause_e cause,
                             tile_header_t header);
    miss_query_entry <= MISS_W'(entry);
    @(posedge clk);
    if (failed) begin
      if (!miss_query_status.failed || miss_query_status.cause != cause)
        fail($sformatf(
             "%s: ready %b failed %b cause %0d, expected failed with cause %0d",
             name,
             miss_query_status.ready,
             miss_query_status.failed,
             int'(miss_query_status.cause),
             int'(cause)
             ));
    end else begin
      if (!miss_query_status.ready || miss_query_status.header != header)
        fail($sformatf(
             "%s: ready %b failed %b header %h, expected ready with header %h",
             name,
             miss_query_status.ready,
             miss_query_status.failed,
             miss_query_status.header,
             header
             ));
    end
  endtask

  // For each gap, a new job: tile R/0 misses and reads its line, held, and
  // tile R/1 misses from 6 cycles after the line is let go to 5 cycles
  // before it, so that its lookup passes the line beat at each stage
  int held = 0;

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

    for (int gap = 0; gap < GAPS; gap++) begin
      int row;
      int first_slot;
      int second_slot;
      int first_entry;
      int second_entry;
      longint start;
      bit first_failed;
      bit second_failed;
      fault_cause_e second_cause;
      string outcome;
      row = 20 + 2 * gap;
      watch_slot = -1;
      second_path = PATH_NONE;
      second_holds = 1'b0;

      job_start <= 1'b1;
      @(posedge clk);
      job_start <= 1'b0;
      repeat (4) @(posedge clk);

      // First tile reads its line
      push('{plane: 1'b0, row: ROW_W'(row), col: COL_W'(0)}, first_slot);
      wait_entry(first_slot);
      first_entry = slot_entry[first_slot];
      start = cycle;
      while (u_miss.state_q[first_entry] != u_miss.MISS_HEADER_WAIT && cycle - start < WATCHDOG)
      @(posedge clk);
      repeat (4) @(posedge clk);

      // Second tile around the line beat
      second_slot = next_slot;
      watch_slot  = second_slot;
      if (gap < 6) begin
        let_go();
        repeat (6 - gap) @(posedge clk);
        push('{plane: 1'b0, row: ROW_W'(row), col: COL_W'(1)}, second_slot);
      end else begin
        push('{plane: 1'b0, row: ROW_W'(row), col: COL_W'(1)}, second_slot);
        repeat (gap - 6) @(posedge clk);
        let_go();
      end
      wait_entry(second_slot);
      second_entry = slot_entry[second_slot];
      start = cycle;
      while (!(u_miss.state_q[first_entry] inside {u_miss.MISS_READY, u_miss.MISS_FAILED}
               && u_miss.state_q[second_entry] inside {u_miss.MISS_READY, u_miss.MISS_FAILED})
             && cycle - start < WATCHDOG)
      @(posedge clk);

      // Both tiles end as their line says, whichever way the header came
      first_failed  = line_kind == LINE_ERROR;
      second_failed = line_kind != LINE_GOOD;
      second_cause  = (line_kind == LINE_ERROR) ? CAUSE_HEADER_READ : CAUSE_HEADER_TAG;
      check_entry(first_entry, $sformatf("gap %0d: tile %0d/0", gap, row), first_failed,
                  CAUSE_HEADER_READ, make_header(row, 0));
      check_entry(second_entry, $sformatf("gap %0d: tile %0d/1", gap, row), second_failed,
                  second_cause, make_header(row, 1));
      if (second_path == PATH_HELD) held++;
      if (second_holds && second_path != PATH_HELD && second_path != PATH_CACHE)
        fail($sformatf("gap %0d: the beat held by the lookup in flight was not used", gap));
      outcome = miss_query_status.failed ?
          $sformatf("failed with cause %0d", int'(miss_query_status.cause)) : "ready";
      $display("gap %0d: tile %0d/1 %s, line beat %s", gap, row, outcome, path_text(second_path));

      start = cycle;
      while ((!tracker_idle || reads.size() != 0) && cycle - start < WATCHDOG) @(posedge clk);
      repeat (10) @(posedge clk);
    end

    $display("lines held: %0d of %0d gaps used the beat held by the lookup in flight (%s line)",
             held, GAPS, line_name);
    if (held == 0) fail("no gap held the line beat and used it on an absent lookup result");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
