// Directed smoke bench of bdn_fetch with behavioral ring, header manager,
// DRAM and decompressor models

`timescale 1ns / 1ps

module bdn_fetch_tb;
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;

  localparam int WIDTH = 8;
  localparam int MAX_HEIGHT = 320;
  localparam logic [TAG_W-1:0] REF_TAG = 8'h5a;

  localparam int ID_BITS = DRAM_ID_W;

  typedef struct {
    logic [ID_BITS-1:0] id;
    logic [DRAM_ADDR_W-1:0] addr;
    int len;
    int sent;
    longint due;
    bit error;
    bit late;
    bit near_timeout;
    bit replay;
    bit echo;
    int hold;
    longint resume;
    bit flight;
  } response_t;

  typedef struct {
    dispatch_t dispatch;
    int words;
    logic [WORD_W-1:0] data[MAX_WORDS];
  } load_t;

  typedef struct {
    logic plane;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    index_result_t result;
    longint due;
  } index_read_t;

  typedef struct {
    load_request_t request;
    int quad;
    longint due;
  } ring_load_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int seed;
  int request_rate;
  int luma_sectors;
  int jobs;
  int abort_at;
  int errors = 0;
  int read_timeout = timeout_plusarg();

  function automatic int timeout_plusarg();
    int value;
    if ($value$plusargs("timeout=%d", value)) return value;
    return 1500;
  endfunction

  always #1 clk = !clk;

  // DUT ports
  job_desc_t job_desc;
  logic job_active;
  logic job_start;
  logic job_drain;
  logic job_abort;
  logic apt_fch_valid;
  tile_pos_t apt_fch_pos;
  logic fch_apt_ready;
  logic fch_apt_route_valid;
  logic fch_apt_route_dcp;
  logic fch_hdr_beat_valid;
  header_beat_t fch_hdr_beat;
  logic fch_hdr_lookup_valid;
  tile_pos_t fch_hdr_lookup_pos;
  logic hdr_fch_lookup_valid;
  header_lookup_t hdr_fch_lookup;
  logic fch_rng_index_rd_valid;
  tile_pos_t fch_rng_index_rd_pos;
  logic fch_rng_index_rd_demand;
  logic rng_fch_index_rd_valid;
  index_result_t rng_fch_index_rd_result;
  logic fch_rng_index_wr_valid;
  tile_pos_t fch_rng_index_wr_pos;
  index_entry_t fch_rng_index_wr_entry;
  logic fch_rng_index_wr_walk;
  logic [1:0][ROW_W-1:0] rng_fch_window_first;
  logic [1:0][ROW_W-1:0] rng_fch_tail_row;
  logic fch_rng_alloc_valid;
  logic fch_rng_alloc_plane;
  logic [ROW_W-1:0] fch_rng_alloc_row;
  logic [SECTORS_W-1:0] fch_rng_alloc_sectors;
  logic rng_fch_alloc_ready;
  logic [SECTOR_W-1:0] rng_fch_alloc_sector;
  logic fch_rng_free_valid;
  logic fch_rng_free_plane;
  logic [ROW_W-1:0] fch_rng_free_upto;
  logic rng_fch_free_ready;
  logic fch_rng_fill_valid;
  fill_word_t fch_rng_fill_word;
  logic rng_fch_fill_ready;
  logic rng_fch_fill_written;
  logic fch_rng_load_valid;
  load_request_t fch_rng_load_request;
  logic rng_fch_load_ready;
  logic [DECOMPRESSORS-1:0] rng_dcp_word_valid;
  load_word_t [DECOMPRESSORS-1:0] rng_dcp_word;
  logic [DECOMPRESSORS-1:0] fch_dcp_valid;
  dispatch_t [DECOMPRESSORS-1:0] fch_dcp_dispatch;
  logic [DECOMPRESSORS-1:0] dcp_fch_ready;
  logic [DECOMPRESSORS-1:0] fch_dcp_word_valid;
  load_word_t [DECOMPRESSORS-1:0] fch_dcp_word;
  logic [DECOMPRESSORS-1:0] dcp_fch_load_done;
  logic [DECOMPRESSORS-1:0] dcp_fch_mark_valid;
  tile_pos_t [DECOMPRESSORS-1:0] dcp_fch_mark_pos;
  fault_cause_e [DECOMPRESSORS-1:0] dcp_fch_mark_cause;
  logic [DECOMPRESSORS-1:0] dcp_fch_verify_valid;
  verify_request_t [DECOMPRESSORS-1:0] dcp_fch_verify;
  logic [DECOMPRESSORS-1:0] fch_dcp_verify_ready;
  logic [DRAM_ID_W-1:0] m_axi_arid;
  logic [DRAM_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [DRAM_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic fch_job_fault_valid;
  fault_record_t fch_job_fault;
  logic job_fch_fault_ready;
  logic fch_job_stale;
  fetch_event_t fch_job_event;
  logic fch_job_idle;

  bdn_fetch u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_desc               (job_desc),
      .job_active             (job_active),
      .job_start              (job_start),
      .job_drain              (job_drain),
      .job_abort              (job_abort),
      .job_abort_issue        (job_abort),
      .apt_fch_valid          (apt_fch_valid),
      .apt_fch_pos            (apt_fch_pos),
      .fch_apt_ready          (fch_apt_ready),
      .fch_apt_route_valid    (fch_apt_route_valid),
      .fch_apt_route_dcp      (fch_apt_route_dcp),
      .fch_hdr_beat_valid     (fch_hdr_beat_valid),
      .fch_hdr_beat           (fch_hdr_beat),
      .fch_hdr_lookup_valid   (fch_hdr_lookup_valid),
      .fch_hdr_lookup_pos     (fch_hdr_lookup_pos),
      .hdr_fch_lookup_valid   (hdr_fch_lookup_valid),
      .hdr_fch_lookup         (hdr_fch_lookup),
      .fch_rng_index_rd_valid (fch_rng_index_rd_valid),
      .fch_rng_index_rd_pos   (fch_rng_index_rd_pos),
      .fch_rng_index_rd_demand(fch_rng_index_rd_demand),
      .rng_fch_index_rd_valid (rng_fch_index_rd_valid),
      .rng_fch_index_rd_result(rng_fch_index_rd_result),
      .fch_rng_index_wr_valid (fch_rng_index_wr_valid),
      .fch_rng_index_wr_pos   (fch_rng_index_wr_pos),
      .fch_rng_index_wr_entry (fch_rng_index_wr_entry),
      .fch_rng_index_wr_walk  (fch_rng_index_wr_walk),
      .rng_fch_window_first   (rng_fch_window_first),
      .rng_fch_tail_row       (rng_fch_tail_row),
      .fch_rng_alloc_valid    (fch_rng_alloc_valid),
      .fch_rng_alloc_plane    (fch_rng_alloc_plane),
      .fch_rng_alloc_row      (fch_rng_alloc_row),
      .fch_rng_alloc_sectors  (fch_rng_alloc_sectors),
      .rng_fch_alloc_ready    (rng_fch_alloc_ready),
      .rng_fch_alloc_sector   (rng_fch_alloc_sector),
      .fch_rng_free_valid     (fch_rng_free_valid),
      .fch_rng_free_plane     (fch_rng_free_plane),
      .fch_rng_free_upto      (fch_rng_free_upto),
      .rng_fch_free_ready     (rng_fch_free_ready),
      .fch_rng_fill_valid     (fch_rng_fill_valid),
      .fch_rng_fill_word      (fch_rng_fill_word),
      .rng_fch_fill_ready     (rng_fch_fill_ready),
      .rng_fch_fill_written   (rng_fch_fill_written),
      .fch_rng_load_valid     (fch_rng_load_valid),
      .fch_rng_load_request   (fch_rng_load_request),
      .rng_fch_load_ready     (rng_fch_load_ready),
      .fch_dcp_valid          (fch_dcp_valid),
      .fch_dcp_dispatch       (fch_dcp_dispatch),
      .dcp_fch_ready          (dcp_fch_ready),
      .fch_dcp_word_valid     (fch_dcp_word_valid),
      .fch_dcp_word           (fch_dcp_word),
      .dcp_fch_load_done      (dcp_fch_load_done),
      .dcp_fch_mark_valid     (dcp_fch_mark_valid),
      .dcp_fch_mark_pos       (dcp_fch_mark_pos),
      .dcp_fch_mark_cause     (dcp_fch_mark_cause),
      .dcp_fch_verify_valid   (dcp_fch_verify_valid),
      .dcp_fch_verify         (dcp_fch_verify),
      .fch_dcp_verify_ready   (fch_dcp_verify_ready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .fch_job_fault_valid    (fch_job_fault_valid),
      .fch_job_fault          (fch_job_fault),
      .job_fch_fault_ready    (job_fch_fault_ready),
      .fch_job_stale          (fch_job_stale),
      .fch_job_event          (fch_job_event),
      .fch_job_idle           (fch_job_idle)
  );

  function automatic int chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Frame content

  // With +line_hold=K the codec first reads luma tiles 12/4 and 12/5, below
  // the window, so both miss and share one header line. DRAM holds the line
  // read of 12/4 and answers it K cycles after the request of 12/5 is
  // taken, so that 12/5 meets the line's beat at each stage of its lookup.
  // Tile 12/5 has an invalid header in this mode.
  localparam tile_pos_t LINE_FIRST = '{plane: 1'b0, row: ROW_W'(12), col: COL_W'(4)};
  localparam tile_pos_t LINE_SECOND = '{plane: 1'b0, row: ROW_W'(12), col: COL_W'(5)};
  bit line_hold_mode = $test$plusargs("line_hold");

  function automatic int line_hold_plusarg();
    int k;
    if ($value$plusargs("line_hold=%d", k)) return k;
    return 0;
  endfunction

  int line_hold_at = line_hold_plusarg();

  function automatic int plane_rows(int plane);
    return plane ? height / 2 : height;
  endfunction

  function automatic tile_header_t make_header(int plane, int row, int col);
    tile_header_t header;
    header = '0;
    header.mode = MODE_COMPRESSED;
    header.sectors = SECTORS_W'(1 + (plane * 7 + row * 5 + col * 3) % 6);
    header.tag = REF_TAG;
    if (plane == 0 && row == 2 && col == 5) header.mode = MODE_INVALID;
    if (line_hold_mode && plane == 0 && row == 12 && col == 5) header.mode = MODE_INVALID;
    header.parity = header_parity(header);
    return header;
  endfunction

  function automatic logic [WORD_W-1:0] record_word(int plane, int row, int col, int word);
    return {
      8'(plane),
      16'(row),
      16'(col),
      16'(word),
      32'h600d_0000 ^ 32'(row * 977 + col * 31),
      40'(plane * 1_000_003 + row * 4099 + col * 257 + word * 17)
    };
  endfunction

  // With +skip the codec stops reading for a run of intra rows and resumes
  // below both windows, so the ring has to skip its windows forward. With
  // +tall the frame has 320 rows and only luma skips, over 296 rows, while
  // chroma is read on, so chroma hits queue behind the luma retirement.
  bit skip_mode;
  bit tall_mode = $test$plusargs("tall");
  int height = tall_mode ? MAX_HEIGHT : 16;

  function automatic bit intra_row(int plane, int row);
    if (tall_mode) return plane == 0 && row >= 4 && row <= 299;
    if (!skip_mode) return 1'b0;
    return plane ? (row >= 2 && row <= 5) : (row >= 3 && row <= 9);
  endfunction

  // Injected faults on record and header reads
  function automatic bit data_error(int plane, int row, int col);
    return plane == 0 && row == 3 && col == 2;
  endfunction

  function automatic bit data_drop(int plane, int row, int col);
    return plane == 0 && row == 5 && col == 4;
  endfunction

  function automatic bit header_error(int plane, int row);
    return plane == 1 && row == 2;
  endfunction

  // The skip runs leave this one out, because its timeout would hold the luma
  // prefetch for longer than the rest of the frame takes
  function automatic bit header_drop(int plane, int row);
    return !skip_mode && !tall_mode && plane == 0 && row == 9;
  endfunction

  function automatic bit marked_tile(tile_pos_t pos);
    return pos.plane == 0 && pos.row == 5 && pos.col == 1;
  endfunction

  function automatic fault_cause_e expected_cause(int plane, int row, int col);
    if (header_error(plane, row) || header_drop(plane, row)) return CAUSE_HEADER_READ;
    if (make_header(plane, row, col).mode == MODE_INVALID) return CAUSE_HEADER;
    if (data_error(plane, row, col)) return CAUSE_READ_ERROR;
    if (data_drop(plane, row, col) || burst_lost_tile[plane][row][col]) return CAUSE_READ_TIMEOUT;
    return CAUSE_NONE;
  endfunction

  // Job
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rate=%d", request_rate)) request_rate = 60;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 1;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    void'($urandom(seed));
    job_desc = '0;
    job_desc.depth10 = 1'b1;
    job_desc.width_tiles = WINDOW_W'(WIDTH);
    job_desc.height_rows = (ROW_W + 1)'(height);
    job_desc.reference_tag = REF_TAG;
    job_desc.target_tag = 8'h33;
    job_desc.reference_header_base[0] = BASE_W'(28'h0010);
    job_desc.reference_header_base[1] = BASE_W'(28'h0020);
    job_desc.reference_data_base[0] = BASE_W'(28'h1000);
    job_desc.reference_data_base[1] = BASE_W'(28'h2000);
    job_desc.window_rows[0] = 7'd6;
    job_desc.window_rows[1] = 7'd4;
    job_desc.trailing_rows[0] = 7'd2;
    job_desc.trailing_rows[1] = 7'd1;
    if ($test$plusargs("ahead")) job_desc.trailing_rows[0] = 7'd4;
    if (!$value$plusargs("luma_sectors=%d", luma_sectors)) luma_sectors = 96;
    job_desc.luma_sectors = (SECTOR_W + 1)'(luma_sectors);
    job_desc.read_timeout = TIMEOUT_W'(read_timeout);
    job_desc.write_timeout = TIMEOUT_W'(read_timeout);
    job_active = 1'b0;
    job_start = 1'b0;
    job_drain = 1'b0;
    job_abort = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    job_active <= 1'b1;
    job_start  <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ($test$plusargs("trace") && cycle % 25 == 0) begin
      $display(
          "%0d prefetch walk %0d/%0d %0d/%0d header next %0d/%0d ready %0d/%0d busy %b first %0d/%0d tail %0d/%0d credit %0d",
          cycle, u_dut.u_prefetch.walk_row_q[0], u_dut.u_prefetch.walk_col_q[0],
          u_dut.u_prefetch.walk_row_q[1], u_dut.u_prefetch.walk_col_q[1],
          u_dut.u_prefetch.header_next_q[0], u_dut.u_prefetch.header_next_q[1],
          u_dut.u_prefetch.header_ready_q[0], u_dut.u_prefetch.header_ready_q[1],
          u_dut.u_prefetch.header_done_q, rng_fch_window_first[0], rng_fch_window_first[1],
          rng_fch_tail_row[0], rng_fch_tail_row[1], u_dut.u_prefetch.credit_q);
    end
  end

  // With +ahead=row or +ahead=col the codec waits until the luma region is
  // full, which stops the luma walk at tile 3/5. It then reads one tile ahead
  // of the walk, 4/2 (its row not yet in a row slot) or 3/7 (its row in its
  // slot), which misses. The record disagrees with its header on every
  // decode, so the decompressor side asks for a verify read, and the codec
  // goes on once the verify mark is taken. Luma trails by four rows here, so
  // that the read does not move the window and the walk stays where it is
  // until the codec reads row 5. The codec reads the tile once more after
  // luma row 6, in place of its reads in raster order, while its row is still
  // in the window, and waits for that read until the walk's fill end of the
  // tile is written.
  function automatic tile_pos_t ahead_plusarg();
    string kind;
    if ($value$plusargs("ahead=%s", kind) && kind == "col")
      return '{plane: 1'b0, row: ROW_W'(3), col: COL_W'(7)};
    return '{plane: 1'b0, row: ROW_W'(4), col: COL_W'(2)};
  endfunction

  bit ahead_mode = $test$plusargs("ahead");
  tile_pos_t ahead_tile = ahead_plusarg();
  int ahead_again = -1;

  // Codec requests: luma then chroma in raster order, some tiles twice, and
  // a few reads back above the window
  tile_pos_t requests[$];
  int request_count;
  int request_limit = 0;
  int marked = 0;
  int header_row_misses = 0;
  int lost_tile_misses = 0;
  int route_count = 0;
  tile_pos_t routed[$];
  int sent = 0;

  function automatic void request_row(int plane, int row);
    if (intra_row(plane, row)) return;
    for (int col = 0; col < WIDTH; col++) begin
      if (ahead_mode && ahead_tile == '{plane: plane[0], row: ROW_W'(row), col: COL_W'(col)})
        continue;
      requests.push_back('{plane: plane[0], row: ROW_W'(row), col: COL_W'(col)});
      if ((row + col) % 7 == 3)
        requests.push_back('{plane: plane[0], row: ROW_W'(row), col: COL_W'(col)});
    end
  endfunction

  // With +pause the codec first reads one tile of chroma row 3, so the
  // chroma window moves to rows 2 to 5
  bit pause_mode = $test$plusargs("pause");
  int request_gate;

  // With +sweep=K the codec first reads luma tile 1/2, exactly K cycles after
  // the cycle the tracker ends that tile's prefetch fill, and waits until then.
  // +sweep_mark also sends a decompressor fault mark of the tile in that
  // cycle, and +sweep_verify a verify mark.
  localparam tile_pos_t SWEEP_TILE = '{plane: 1'b0, row: ROW_W'(1), col: COL_W'(2)};
  function automatic int sweep_plusarg();
    int k;
    if ($value$plusargs("sweep=%d", k)) return k;
    return -1;
  endfunction

  int sweep_at = sweep_plusarg();
  bit sweep_mark = $test$plusargs("sweep_mark");
  bit sweep_verify = $test$plusargs("sweep_verify");

  // With +flight=K the decompressor side asks for a verify read of the same
  // tile once its prefetch fill has every beat but the last, and DRAM holds
  // the last beat of both reads. It then sends the verify read's last beat,
  // and the fill's K cycles later, so the verify mark is taken from a few
  // cycles after the fill's last beat to long before it. With
  // +flight_stage=D the bench holds the tracker pool full from the cycle the
  // fill reaches the prefetcher's read stage, gives a verify mark of the tile
  // there and lets the fill go D cycles after the mark is taken (1 or more).
  // Either way the codec first reads the tile once its fill end and its mark
  // are both written.
  function automatic int flight_plusarg();
    int k;
    if ($value$plusargs("flight=%d", k)) return k;
    return -1;
  endfunction

  function automatic int flight_stage_plusarg();
    int d;
    if ($value$plusargs("flight_stage=%d", d)) return d;
    return 3;
  endfunction

  int flight_at = flight_plusarg();
  int flight_stage_at = flight_stage_plusarg();
  bit flight_stage = $test$plusargs("flight_stage");
  bit flight_mode = $test$plusargs("flight");

  // The tall frame is read as a codec reads it, two luma rows to a chroma row
  initial begin
    skip_mode = $test$plusargs("skip");
    if (pause_mode) requests.push_back('{plane: 1'b1, row: ROW_W'(3), col: '0});
    if (sweep_at >= 0 || flight_mode) requests.push_back(SWEEP_TILE);
    if (ahead_mode) requests.push_back(ahead_tile);
    if (line_hold_mode) begin
      requests.push_back(LINE_FIRST);
      requests.push_back(LINE_SECOND);
    end
    if (tall_mode) begin
      for (int row = 0; row < height / 2; row++) begin
        request_row(0, 2 * row);
        request_row(0, 2 * row + 1);
        request_row(1, row);
      end
    end else begin
      for (int plane = 0; plane < 2; plane++) begin
        for (int row = 0; row < plane_rows(plane); row++) begin
          if (intra_row(plane, row)) continue;
          request_row(plane, row);
          if (plane == 0 && row == 10)
            requests.push_back('{plane: 1'b0, row: ROW_W'(1), col: COL_W'(6)});
          if (plane == 0 && row == 12)
            requests.push_back('{plane: 1'b0, row: ROW_W'(3), col: COL_W'(2)});
          if (plane == 0 && (row == 6 || row == 7))
            requests.push_back('{plane: 1'b0, row: ROW_W'(5), col: COL_W'(1)});
          if (ahead_mode && plane == 0 && row == 6) begin
            ahead_again = requests.size();
            requests.push_back(ahead_tile);
          end
        end
      end
    end
    request_count = requests.size();
  end

  always @(posedge clk) begin
    if (!rst_n || !job_active) begin
      apt_fch_valid <= 1'b0;
    end else begin
      if (apt_fch_valid && fch_apt_ready) sent++;
      if (!apt_fch_valid || fch_apt_ready) begin
        if (sent < request_limit && sent < request_gate && !job_abort
            && (sent - route_count) < 32 && chance(
                request_rate
            )) begin
          apt_fch_valid <= 1'b1;
          apt_fch_pos   <= requests[sent%request_count];
        end else begin
          apt_fch_valid <= 1'b0;
        end
      end
    end
  end

  // Header manager model
  bit header_row_cached[2][MAX_HEIGHT];
  bit header_row_failed[2][MAX_HEIGHT];
  bit header_beat_cached[2][MAX_HEIGHT][8];
  bit header_beat_failed[2][MAX_HEIGHT][8];
  logic [1:0] lookup_valid_q;
  header_lookup_t lookup_result_q;

  function automatic header_lookup_t lookup_header(tile_pos_t pos);
    header_lookup_t result;
    tile_header_t header;
    bit cached;
    bit failed;
    result = '0;
    cached = header_row_cached[pos.plane][pos.row] || header_beat_cached[pos.plane][pos.row][pos.col[5:3]];
    failed = header_row_failed[pos.plane][pos.row] || header_beat_failed[pos.plane][pos.row][pos.col[5:3]];
    header = make_header(pos.plane, pos.row, pos.col);
    if (!cached) begin
      result.status = LOOKUP_ABSENT;
    end else if (failed) begin
      result.status = LOOKUP_FAULTED;
      result.cause  = CAUSE_HEADER_READ;
    end else if (header.mode == MODE_INVALID) begin
      result.status = LOOKUP_FAULTED;
      result.cause  = CAUSE_HEADER;
      result.header = header;
    end else begin
      result.status = LOOKUP_VALID;
      result.header = header;
    end
    return result;
  endfunction

  always @(posedge clk) begin
    // A lookup is answered from the beats taken before its own cycle, as the
    // header cache does, so it is read here ahead of this cycle's beat
    lookup_result_q <= lookup_header(fch_hdr_lookup_pos);

    if (job_start) begin
      for (int p = 0; p < 2; p++) begin
        for (int r = 0; r < height; r++) begin
          header_row_cached[p][r] = 1'b0;
          header_row_failed[p][r] = 1'b0;
          for (int b = 0; b < 8; b++) begin
            header_beat_cached[p][r][b] = 1'b0;
            header_beat_failed[p][r][b] = 1'b0;
          end
        end
      end
    end
    if (fch_hdr_beat_valid) begin
      if (fch_hdr_beat.miss) begin
        header_beat_cached[fch_hdr_beat.plane][fch_hdr_beat.row][fch_hdr_beat.beat] = 1'b1;
        header_beat_failed[fch_hdr_beat.plane][fch_hdr_beat.row][fch_hdr_beat.beat] = fch_hdr_beat.error;
      end else begin
        header_row_cached[fch_hdr_beat.plane][fch_hdr_beat.row] = 1'b1;
        if (fch_hdr_beat.error) header_row_failed[fch_hdr_beat.plane][fch_hdr_beat.row] = 1'b1;
        for (int i = 0; i < 8; i++) begin
          if (!fch_hdr_beat.error && fch_hdr_beat.data[16*i+:16] != make_header(
                  fch_hdr_beat.plane, fch_hdr_beat.row, 8 * fch_hdr_beat.beat + i
              )) begin
            fail($sformatf(
                 "header beat data plane %0d row %0d beat %0d",
                 fch_hdr_beat.plane,
                 fch_hdr_beat.row,
                 fch_hdr_beat.beat
                 ));
            break;
          end
        end
      end
    end
    lookup_valid_q <= {lookup_valid_q[0], fch_hdr_lookup_valid && rst_n};
    hdr_fch_lookup_valid <= lookup_valid_q[0];
    hdr_fch_lookup <= lookup_result_q;
  end

  // Ring model
  bit real_ring;
  logic model_index_rd_valid;
  index_result_t model_index_rd_result;
  logic model_alloc_ready;
  logic [SECTOR_W-1:0] model_alloc_sector;
  logic model_free_ready;
  logic model_fill_ready;
  logic model_fill_written;
  logic model_load_ready;
  logic [DECOMPRESSORS-1:0] model_dcp_word_valid;
  load_word_t [DECOMPRESSORS-1:0] model_dcp_word;
  logic [1:0][ROW_W-1:0] model_window_first;
  logic [1:0][ROW_W-1:0] model_tail_row;

  logic ring_index_rd_valid;
  index_result_t ring_index_rd_result;
  logic [1:0][ROW_W-1:0] ring_window_first;
  logic [1:0][ROW_W-1:0] ring_tail_row;
  logic ring_alloc_ready;
  logic [SECTOR_W-1:0] ring_alloc_sector;
  logic ring_free_ready;
  logic ring_fill_ready;
  logic ring_fill_written;
  logic ring_load_ready;
  logic [DECOMPRESSORS-1:0] ring_dcp_word_valid;
  load_word_t [DECOMPRESSORS-1:0] ring_dcp_word;
  logic [CORRECTED_W-1:0] ring_ecc_corrected;

  index_entry_t index_table[2][MAX_HEIGHT][64];
  int slot_row[2][64];
  int slot_progress[2][64];
  int first_row[2];
  int tail_row[2];
  int below_run[2];
  int skips[2];
  int skip_first[2];
  bit ever_in_window[2][MAX_HEIGHT];
  bit walked_row[2][MAX_HEIGHT];
  int head_sector[2];
  int used_sectors[2];
  int row_sectors[2][MAX_HEIGHT];
  int sector_row[8192];
  int ring_loads_open[2][MAX_HEIGHT];
  logic [WORD_W-1:0] ring_words[int];
  index_read_t index_reads[$];
  ring_load_t ring_loads[$];
  fill_word_t model_fill_queue[$];
  bit model_fill_waited;

  function automatic int region_base(int plane);
    return plane ? int'(job_desc.luma_sectors) : 0;
  endfunction

  function automatic int region_size(int plane);
    return plane ? 8192 - int'(job_desc.luma_sectors) : int'(job_desc.luma_sectors);
  endfunction

  function automatic int ring_word(int plane, int sector, int index);
    int offset;
    offset = (sector - region_base(plane)) * 2 + index;
    if (offset >= 2 * region_size(plane)) offset -= 2 * region_size(plane);
    return region_base(plane) * 2 + offset;
  endfunction

  function automatic void open_window(int plane);
    for (
        int r = first_row[plane]; r < first_row[plane] + int'(job_desc.window_rows[plane]); r++
    ) begin
      if (r < height) ever_in_window[plane][r] = 1'b1;
    end
  endfunction

  function automatic int slot_of(int plane, int row);
    return plane ? row % 32 : row % 64;
  endfunction

  always_comb begin
    model_alloc_ready  = 1'b0;
    model_alloc_sector = SECTOR_W'(head_sector[fch_rng_alloc_plane]);
    if (fch_rng_alloc_valid) begin
      model_alloc_ready = used_sectors[fch_rng_alloc_plane] + int'(fch_rng_alloc_sectors)
          <= region_size(fch_rng_alloc_plane);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      foreach (sector_row[s]) sector_row[s] = -1;
      for (int p = 0; p < 2; p++) begin
        first_row[p] = 0;
        tail_row[p] = 0;
        below_run[p] = 0;
        skips[p] = 0;
        skip_first[p] = height;
        for (int r = 0; r < height; r++) begin
          ever_in_window[p][r] = 1'b0;
          walked_row[p][r] = 1'b0;
        end
        open_window(p);
        head_sector[p]  = region_base(p);
        used_sectors[p] = 0;
        for (int r = 0; r < height; r++) row_sectors[p][r] = 0;
        for (int r = 0; r < height; r++) ring_loads_open[p][r] = 0;
        for (int s = 0; s < 64; s++) begin
          slot_row[p][s] = -1;
          slot_progress[p][s] = 0;
        end
      end
      model_index_rd_valid <= 1'b0;
      model_free_ready <= 1'b0;
      model_fill_ready <= 1'b0;
      model_fill_written <= 1'b0;
      model_fill_queue.delete();
      model_fill_waited = 1'b0;
      model_load_ready <= 1'b0;
      model_dcp_word_valid <= '0;
    end else begin
      if (fch_rng_index_wr_valid) begin
        int p;
        int r;
        int s;
        p = fch_rng_index_wr_pos.plane;
        r = fch_rng_index_wr_pos.row;
        s = slot_of(p, r);
        if ($test$plusargs("trace"))
          $display(
              "%0d index write %0d/%0d/%0d walk %0d state %0d sector %0d sectors %0d",
              cycle,
              fch_rng_index_wr_pos.plane,
              fch_rng_index_wr_pos.row,
              fch_rng_index_wr_pos.col,
              fch_rng_index_wr_walk,
              fch_rng_index_wr_entry.state,
              fch_rng_index_wr_entry.sector,
              fch_rng_index_wr_entry.header.sectors
          );
        if (fch_rng_index_wr_walk) begin
          if (fch_rng_index_wr_pos.col == 0) slot_row[p][s] = r;
          else if (slot_row[p][s] != r)
            fail($sformatf("walk write to slot of row %0d for row %0d", slot_row[p][s], r));
          slot_progress[p][s] = int'(fch_rng_index_wr_pos.col) + 1;
          if (r < tail_row[p]) fail($sformatf("walk write to retired row %0d", r));
          if (!ever_in_window[p][r])
            fail($sformatf("walk write to plane %0d row %0d, never inside the window", p, r));
          walked_row[p][r] = 1'b1;
        end
        index_table[p][r][fch_rng_index_wr_pos.col] = fch_rng_index_wr_entry;
      end

      // Index results, built at delivery so earlier writes are seen
      model_index_rd_valid <= 1'b0;
      if (index_reads.size() != 0 && index_reads[0].due == cycle) begin
        index_read_t read;
        index_result_t result;
        int slot;
        read = index_reads.pop_front();
        slot = slot_of(read.plane, read.row);
        result = read.result;
        result.entry = index_table[read.plane][read.row][read.col];
        if (slot_row[read.plane][slot] != int'(read.row) || int'(read.col) >= slot_progress[read.plane][slot]) begin
          result.entry.state = ENTRY_EMPTY;
        end
        model_index_rd_valid  <= 1'b1;
        model_index_rd_result <= result;
      end

      if (fch_rng_index_rd_valid) begin
        index_read_t read;
        index_result_t result;
        int p;
        int r;
        p = fch_rng_index_rd_pos.plane;
        r = fch_rng_index_rd_pos.row;
        result = '0;
        result.in_window = r >= first_row[p] && r < first_row[p] + int'(job_desc.window_rows[p]);
        if (!fch_rng_index_rd_demand) fail("index read without demand");
        // Four demand reads below the window, none inside, move it as one
        // read inside would
        if (result.in_window) below_run[p] = 0;
        else if (r >= first_row[p] + int'(job_desc.window_rows[p])) below_run[p]++;
        if ((result.in_window || below_run[p] == 4)
            && r >= first_row[p] + int'(job_desc.trailing_rows[p])) begin
          first_row[p] = r - int'(job_desc.trailing_rows[p]);
          result.advance = 1'b1;
          result.retire_upto = ROW_W'(first_row[p] - 1);
          open_window(p);
        end
        if (below_run[p] == 4) begin
          below_run[p] = 0;
          if (skips[p] == 0) skip_first[p] = first_row[p];
          skips[p]++;
        end
        read = '{
            plane: fch_rng_index_rd_pos.plane,
            row: fch_rng_index_rd_pos.row,
            col: fch_rng_index_rd_pos.col,
            result: result,
            due: cycle + 1
        };
        index_reads.push_back(read);
      end

      if (fch_rng_alloc_valid && rng_fch_alloc_ready) begin
        int p;
        p = fch_rng_alloc_plane;
        if (int'(fch_rng_alloc_row) < tail_row[p]) fail("allocation for a freed row");
        if ($test$plusargs("trace"))
          $display(
              "%0d alloc plane %0d row %0d sectors %0d at %0d, %0d used",
              cycle,
              p,
              fch_rng_alloc_row,
              fch_rng_alloc_sectors,
              head_sector[p],
              used_sectors[p]
          );
        for (int i = 0; i < int'(fch_rng_alloc_sectors); i++) begin
          int sector;
          sector = head_sector[p] + i;
          if (sector >= region_base(p) + region_size(p)) sector -= region_size(p);
          if (sector_row[sector] >= 0 && ring_loads_open[p][sector_row[sector]] != 0)
            fail($sformatf(
                 "sector %0d of row %0d given to row %0d while a load of it is outstanding",
                 sector,
                 sector_row[sector],
                 fch_rng_alloc_row
                 ));
          sector_row[sector] = int'(fch_rng_alloc_row);
        end
        used_sectors[p] += int'(fch_rng_alloc_sectors);
        row_sectors[p][fch_rng_alloc_row] += int'(fch_rng_alloc_sectors);
        head_sector[p] += int'(fch_rng_alloc_sectors);
        if (head_sector[p] >= region_base(p) + region_size(p)) head_sector[p] -= region_size(p);
      end

      if (fch_rng_free_valid && rng_fch_free_ready) begin
        int p;
        p = fch_rng_free_plane;
        if (int'(fch_rng_free_upto) >= first_row[p]) fail("free inside the window");
        if ($test$plusargs("trace"))
          $display(
              "%0d free plane %0d up to row %0d from %0d", cycle, p, fch_rng_free_upto, tail_row[p]
          );
        while (tail_row[p] <= int'(fch_rng_free_upto)) begin
          used_sectors[p] -= row_sectors[p][tail_row[p]];
          row_sectors[p][tail_row[p]] = 0;
          tail_row[p]++;
        end
      end
      model_free_ready   <= chance(70);

      // Fill queue as the ring keeps it: two words, the ready taken from the
      // count, and the head written at once or after one refusal. Loads see a
      // word only once it is written, and each last word gives a written pulse
      // in the next cycle.
      // In the sweep every word is written at once, so that the lookup's
      // distance from the index write depends on the sweep cycle alone.
      model_fill_written <= 1'b0;
      if (model_fill_queue.size() != 0) begin
        if (burst_count > 0 ? burst_ring_write() : (sweep_at >= 0 || model_fill_waited || chance(
                85
            ))) begin
          fill_word_t word;
          word = model_fill_queue.pop_front();
          if (burst_held > 0 && word.last && burst_word_tile(word) == burst_held_pos[0])
            burst_d1_written = cycle;
          ring_words[ring_word(word.plane, word.sector, word.index)] = word.data;
          model_fill_written <= word.last;
          model_fill_waited = 1'b0;
        end else begin
          model_fill_waited = 1'b1;
        end
      end
      if (fch_rng_fill_valid && rng_fch_fill_ready) begin
        model_fill_queue.push_back(fch_rng_fill_word);
        if ($test$plusargs("trace"))
          $display(
              "%0d fill word %0d (plane %0d sector %0d index %0d) %h",
              cycle,
              ring_word(
                  fch_rng_fill_word.plane, fch_rng_fill_word.sector, fch_rng_fill_word.index
              ),
              fch_rng_fill_word.plane,
              fch_rng_fill_word.sector,
              fch_rng_fill_word.index,
              fch_rng_fill_word.data[127:72]
          );
      end
      model_fill_ready <= model_fill_queue.size() < 2;

      if (fch_rng_load_valid && rng_fch_load_ready) begin
        ring_loads.push_back('{request: fch_rng_load_request, quad: 0, due: cycle + 2});
      end
      model_load_ready <= chance(80);

      model_dcp_word_valid <= '0;
      if (ring_loads.size() != 0 && ring_loads[0].due <= cycle) begin
        load_word_t word;
        load_request_t request;
        int quads;
        request = ring_loads[0].request;
        quads = (int'(request.sectors) + 1) / 2;
        word = '0;
        word.index = 2'(ring_loads[0].quad);
        word.last = ring_loads[0].quad == quads - 1;
        for (int j = 0; j < 4; j++) begin
          int w;
          w = ring_word(request.plane, request.sector, 4 * ring_loads[0].quad + j);
          word.data[j] = ring_words.exists(w) ? ring_words[w] : '0;
        end
        model_dcp_word_valid[request.target] <= 1'b1;
        model_dcp_word[request.target] <= word;
        if (word.last) void'(ring_loads.pop_front());
        else ring_loads[0].quad++;
      end
    end
  end

  // With +real_ring the ring RTL serves the fetch engine and the model above
  // only follows it and checks it. The ring's inputs stay quiet otherwise, so
  // its bound checks never see a conversation it was not part of.
  initial real_ring = $test$plusargs("real_ring");

  assign model_window_first[0] = ROW_W'(first_row[0]);
  assign model_window_first[1] = ROW_W'(first_row[1]);
  assign model_tail_row[0] = ROW_W'(tail_row[0]);
  assign model_tail_row[1] = ROW_W'(tail_row[1]);

  bdn_ring u_ring (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_desc               (job_desc),
      .job_start              (job_start),
      .fch_rng_index_rd_valid (real_ring && fch_rng_index_rd_valid),
      .fch_rng_index_rd_pos   (fch_rng_index_rd_pos),
      .fch_rng_index_rd_demand(fch_rng_index_rd_demand),
      .rng_fch_index_rd_valid (ring_index_rd_valid),
      .rng_fch_index_rd_result(ring_index_rd_result),
      .fch_rng_index_wr_valid (real_ring && fch_rng_index_wr_valid),
      .fch_rng_index_wr_pos   (fch_rng_index_wr_pos),
      .fch_rng_index_wr_entry (fch_rng_index_wr_entry),
      .fch_rng_index_wr_walk  (fch_rng_index_wr_walk),
      .rng_fch_window_first   (ring_window_first),
      .rng_fch_tail_row       (ring_tail_row),
      .fch_rng_alloc_valid    (real_ring && fch_rng_alloc_valid),
      .fch_rng_alloc_plane    (fch_rng_alloc_plane),
      .fch_rng_alloc_row      (fch_rng_alloc_row),
      .fch_rng_alloc_sectors  (fch_rng_alloc_sectors),
      .rng_fch_alloc_ready    (ring_alloc_ready),
      .rng_fch_alloc_sector   (ring_alloc_sector),
      .fch_rng_free_valid     (real_ring && fch_rng_free_valid),
      .fch_rng_free_plane     (fch_rng_free_plane),
      .fch_rng_free_upto      (fch_rng_free_upto),
      .rng_fch_free_ready     (ring_free_ready),
      .fch_rng_fill_valid     (real_ring && fch_rng_fill_valid),
      .fch_rng_fill_word      (fch_rng_fill_word),
      .rng_fch_fill_ready     (ring_fill_ready),
      .rng_fch_fill_written   (ring_fill_written),
      .fch_rng_load_valid     (real_ring && fch_rng_load_valid),
      .fch_rng_load_request   (fch_rng_load_request),
      .rng_fch_load_ready     (ring_load_ready),
      .rng_dcp_word_valid     (ring_dcp_word_valid),
      .rng_dcp_word           (ring_dcp_word),
      .rng_job_ecc_corrected  (ring_ecc_corrected)
  );

  assign rng_fch_index_rd_valid  = real_ring ? ring_index_rd_valid : model_index_rd_valid;
  assign rng_fch_index_rd_result = real_ring ? ring_index_rd_result : model_index_rd_result;
  assign rng_fch_window_first    = real_ring ? ring_window_first : model_window_first;
  assign rng_fch_tail_row        = real_ring ? ring_tail_row : model_tail_row;
  assign rng_fch_alloc_ready     = real_ring ? ring_alloc_ready : model_alloc_ready;
  assign rng_fch_alloc_sector    = real_ring ? ring_alloc_sector : model_alloc_sector;
  assign rng_fch_free_ready      = real_ring ? ring_free_ready : model_free_ready;
  assign rng_fch_fill_ready      = real_ring ? ring_fill_ready : model_fill_ready;
  assign rng_fch_fill_written    = real_ring ? ring_fill_written : model_fill_written;
  assign rng_fch_load_ready      = real_ring ? ring_load_ready : model_load_ready;
  assign rng_dcp_word_valid      = real_ring ? ring_dcp_word_valid : model_dcp_word_valid;
  assign rng_dcp_word            = real_ring ? ring_dcp_word : model_dcp_word;

  // The ring RTL against the model. The model frees a whole range at once
  // and the ring one row per cycle, so tails and free space are compared
  // between frees. The model keeps the entries of retired rows and its empty
  // entries keep stale fields, so entries are compared inside the window and
  // only when the model holds one. Both have settled by the falling edge.
  int ring_checks = 0;

  always @(negedge clk) begin
    if (real_ring && rst_n && !job_start) begin
      ring_checks++;
      if (ring_window_first != model_window_first) begin
        fail($sformatf(
             "ring windows %0d/%0d, model %0d/%0d",
             ring_window_first[0],
             ring_window_first[1],
             model_window_first[0],
             model_window_first[1]
             ));
      end
      if (!fch_rng_free_valid && ring_tail_row != model_tail_row) begin
        fail($sformatf(
             "ring tails %0d/%0d, model %0d/%0d",
             ring_tail_row[0],
             ring_tail_row[1],
             model_tail_row[0],
             model_tail_row[1]
             ));
      end
      if (!fch_rng_free_valid && fch_rng_alloc_valid
          && (ring_alloc_ready != model_alloc_ready || ring_alloc_sector != model_alloc_sector))
      begin
        fail($sformatf(
             "ring allocation %b at %0d, model %b at %0d",
             ring_alloc_ready,
             ring_alloc_sector,
             model_alloc_ready,
             model_alloc_sector
             ));
      end
      if (ring_index_rd_valid != model_index_rd_valid) fail("ring index result out of step");
      if (ring_index_rd_valid
          && (ring_index_rd_result.in_window != model_index_rd_result.in_window
              || (ring_index_rd_result.in_window
                  && ring_index_rd_result.entry.state != model_index_rd_result.entry.state)
              || (ring_index_rd_result.in_window && model_index_rd_result.entry.state != ENTRY_EMPTY
                  && ring_index_rd_result.entry != model_index_rd_result.entry))) begin
        fail($sformatf(
             "ring index result in %b state %0d, model in %b state %0d",
             ring_index_rd_result.in_window,
             ring_index_rd_result.entry.state,
             model_index_rd_result.in_window,
             model_index_rd_result.entry.state
             ));
      end
    end
  end

  // DRAM model
  response_t responses[$];
  bit presenting = 1'b0;
  int present_index;
  int stale_count = 0;
  int late_count = 0;

  // With +edge a tenth of the reads answer within 12 cycles either side of
  // their timeout. Such a tile or header row may end in a timeout.
  bit edge_mode;
  bit edge_tile[2][MAX_HEIGHT][WIDTH];
  bit edge_row[2][MAX_HEIGHT];
  int edge_early = 0;
  int edge_late = 0;
  int ar_count = 0;
  int end_count = 0;

  initial edge_mode = $test$plusargs("edge");

  // With +latency=N every normal response comes N cycles later, so that all
  // trackers are busy and misses and fills queue up for one
  int extra_latency;

  initial if (!$value$plusargs("latency=%d", extra_latency)) extra_latency = 0;

  // With +replay=N the model sends N duplicates of finished responses. Each
  // goes to a tracker that has been given a new read of the same ID and
  // generation and is still waiting for its AR handshake, which is held off
  // until the duplicate has been sent. +replay_id=H sends them only to ID H.
  // With +replay_open the AR may be accepted once the duplicate's first beat
  // has gone out, so its later beats arrive after the new read is issued.
  int replay_budget;
  int replay_id;
  int replays_sent = 0;
  bit replay_active = 1'b0;
  bit replay_open;
  bit replay_started = 1'b0;
  response_t finished[int];

  // With +echo=N the model sends N more duplicates, each in the cycle after
  // the last beat of the response it copies, and holds the duplicate's later
  // beats for 10 to 30 cycles. No AR is accepted before the duplicate's first
  // beat, which leaves it a copy of the old read. The tracker is often given
  // a new read of the same ID and generation in the gap, which must not take
  // the later beats.
  int echo_budget;
  int echoes_sent = 0;
  int echoes_across = 0;
  bit echo_waiting = 1'b0;

  initial begin
    if (!$value$plusargs("echo=%d", echo_budget)) echo_budget = 0;
  end

  initial begin
    if (!$value$plusargs("replay=%d", replay_budget)) replay_budget = 0;
    if (!$value$plusargs("replay_id=%h", replay_id)) replay_id = -1;
    replay_open = $test$plusargs("replay_open");
  end

  // Fill end bursts. With +burst=N the first N record reads accepted in N
  // consecutive cycles never get a response, so their trackers time out back
  // to back (T1 to TN). The responses of the next two records read at least
  // eight cycles later (D1 and D2) are held, and D1's last two beats are sent
  // so that its fill ends in the cycle before T1's and D2's fill ends just
  // after TN's. The codec waits until D2's read is out, reads D2's tile twice
  // so both reads merge onto the fill, and waits again until the tile is
  // written. +burst_shift moves the held beats by that many cycles.
  //
  // The ring model writes every fill word one cycle late, as long as the
  // ring may hold a word behind loads, so D1's pulse comes 4 cycles after its
  // fill end. With +burst_delay=K it writes D2's last word instead so that
  // D2's pulse comes K cycles after D1's. K of 4 and 5 is slower than the
  // ring, and only makes D2 wait at the head.
  function automatic int burst_plusarg(string name);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return 0;
  endfunction

  int burst_count = burst_plusarg("burst");
  int burst_delay = burst_plusarg("burst_delay");
  int burst_shift = burst_plusarg("burst_shift");
  bit burst_lost_tile[2][MAX_HEIGHT][WIDTH];
  tile_pos_t burst_run[$];
  logic [ID_BITS-1:0] burst_run_id[$];
  longint burst_run_last = -1;
  longint burst_first_ar = -1;
  longint burst_resume = -1;
  tile_pos_t burst_lost[$];
  tile_pos_t burst_held_pos[2];
  int burst_held = 0;
  longint burst_d1_written = -1;

  initial begin
    if (burst_count > 8) begin
      fail("+burst takes at most 8 reads");
      burst_count = 8;
    end
  end

  function automatic bit burst_forming();
    return burst_count > 0 && burst_first_ar < 0;
  endfunction

  // Only the held beats go out around the burst
  function automatic bit burst_window();
    return burst_resume >= 0 && cycle >= burst_resume - 20 && cycle < burst_resume + 40;
  endfunction

  function automatic bit record_tile(logic [DRAM_ADDR_W-1:0] addr, output tile_pos_t pos);
    pos = '0;
    for (int p = 0; p < 2; p++) begin
      logic [DRAM_ADDR_W-1:0] base;
      logic [DRAM_ADDR_W-1:0] offset;
      base   = {job_desc.reference_data_base[p], 12'h000};
      offset = addr - base;
      if (addr >= base && offset < 40'h80_0000) begin
        pos = '{plane: p[0], row: ROW_W'(offset[22:14]), col: COL_W'(offset[13:8])};
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic tile_pos_t burst_word_tile(fill_word_t word);
    return
    '{plane: word.data[120], row: ROW_W'(word.data[119:104]), col: COL_W'(word.data[103:88])}
    ;
  endfunction

  task automatic burst_read(inout response_t response, output bit drop);
    tile_pos_t pos;
    drop = 1'b0;
    if (!record_tile(response.addr, pos)) return;
    if (burst_lost_tile[pos.plane][pos.row][pos.col]) begin
      drop = 1'b1;
      return;
    end
    if (expected_cause(pos.plane, pos.row, pos.col) != CAUSE_NONE || marked_tile(pos)) begin
      if (burst_first_ar < 0) begin
        burst_run.delete();
        burst_run_id.delete();
      end
      return;
    end
    if (burst_first_ar < 0) begin
      if (burst_run.size() != 0 && cycle != burst_run_last + 1) begin
        burst_run.delete();
        burst_run_id.delete();
      end
      burst_run.push_back(pos);
      burst_run_id.push_back(response.id);
      burst_run_last = cycle;
      if (burst_run.size() == burst_count) begin
        burst_first_ar = cycle - burst_count + 1;
        burst_resume = burst_first_ar + read_timeout - 2 + burst_shift;
        burst_lost = burst_run;
        foreach (burst_run[k])
        burst_lost_tile[burst_run[k].plane][burst_run[k].row][burst_run[k].col] = 1'b1;

        // The earlier reads of the run are taken back before their first beat
        foreach (burst_run_id[k]) begin
          for (int i = responses.size() - 1; i >= 0; i--) begin
            if (responses[i].id == burst_run_id[k] && !responses[i].replay) begin
              if (responses[i].sent != 0 || (presenting && present_index == i))
                fail("burst read answered before the burst was complete");
              if (presenting && present_index > i) present_index--;
              responses.delete(i);
            end
          end
        end
        drop = 1'b1;
      end
    end else if (burst_held < 2 && cycle >= burst_first_ar + burst_count + 8) begin
      if (burst_held == 0) begin
        response.hold   = response.len - 2;
        response.due    = burst_resume - 60;
        response.resume = burst_resume;
      end else begin
        response.hold   = response.len - 1;
        response.due    = burst_resume - 45;
        response.resume = burst_resume + 2;
      end
      burst_held_pos[burst_held] = pos;
      burst_held++;
      if (burst_held == 2) begin
        requests.push_front(pos);
        requests.push_front(pos);
        request_count = requests.size();
        request_limit += 2;
        request_gate = 2;
      end
    end
  endtask

  // Every word is held once, D2's last word as +burst_delay asks
  function automatic bit burst_ring_write();
    fill_word_t head;
    head = model_fill_queue[0];
    if (burst_delay > 0 && head.last && burst_held == 2 && burst_word_tile(
            head
        ) == burst_held_pos[1])
      return burst_d1_written >= 0 && cycle >= burst_d1_written + burst_delay;
    return model_fill_waited;
  endfunction

  // Flight reads of the tile, the fill first and then the verify read. Both
  // are held at their last beat, and once both wait there the verify read's
  // goes out first and the fill's K cycles later, with every other response
  // held back meanwhile.
  localparam longint HELD_ON = 64'h7fff_ffff_ffff_ffff;

  // Line hold state. Once the line is let go, only its beat may go out.
  int line_hold_id = -1;
  longint line_second_taken = -1;
  longint line_release = -1;
  longint line_sent = -1;

  function automatic logic [DRAM_ADDR_W-1:0] line_address(tile_pos_t pos);
    return {job_desc.reference_header_base[pos.plane], 12'h000}
        + DRAM_ADDR_W'({pos.row, pos.col[5:3], 4'h0});
  endfunction

  function automatic bit line_window();
    return line_release >= 0 && cycle >= line_release && line_sent < 0;
  endfunction
  int flight_reads = 0;
  int flight_fill_id = -1;
  int flight_verify_id = -1;
  int flight_left = 0;
  longint flight_release = -1;
  int flight_decodes = 0;
  int ahead_decodes = 0;
  int ahead_ring_decodes = 0;

  function automatic bit flight_window();
    return flight_release >= 0 && flight_left > 0;
  endfunction

  task automatic flight_read(inout response_t response);
    tile_pos_t pos;
    if (!record_tile(response.addr, pos) || pos != SWEEP_TILE) return;
    flight_reads++;
    if (flight_at < 0 || flight_verify_id >= 0) return;
    response.flight = 1'b1;
    response.hold   = response.len - 1;
    response.resume = HELD_ON;
    if (flight_fill_id < 0) flight_fill_id = int'(response.id);
    else flight_verify_id = int'(response.id);
    flight_left++;
  endtask

  function automatic void flight_schedule();
    int held;
    held = 0;
    foreach (responses[i]) begin
      if (responses[i].flight && responses[i].sent == responses[i].len - 1) held++;
    end
    if (held != 2) return;
    flight_release = cycle + 4;
    foreach (responses[i]) begin
      if (responses[i].flight)
        responses[i].resume = flight_release
            + ((int'(responses[i].id) == flight_fill_id) ? flight_at : 0);
    end
  endfunction

  function automatic void mark_edge(logic [DRAM_ADDR_W-1:0] addr);
    logic [DRAM_ADDR_W-1:0] offset;
    for (int p = 0; p < 2; p++) begin
      offset = addr - {job_desc.reference_header_base[p], 12'h000};
      if (addr >= {job_desc.reference_header_base[p], 12'h000} && offset < 40'h1_0000) begin
        edge_row[p][int'(offset[15:7])] = 1'b1;
      end
      offset = addr - {job_desc.reference_data_base[p], 12'h000};
      if (addr >= {job_desc.reference_data_base[p], 12'h000} && offset < 40'h80_0000) begin
        edge_tile[p][int'(offset[22:14])][int'(offset[13:8])] = 1'b1;
      end
    end
  endfunction

  function automatic logic [AXI_DATA_W-1:0] dram_beat(logic [DRAM_ADDR_W-1:0] addr, int beat,
                                                      output bit error, output bit drop);
    logic [DRAM_ADDR_W-1:0] base;
    logic [DRAM_ADDR_W-1:0] offset;
    logic [ AXI_DATA_W-1:0] data;
    error = 1'b0;
    drop  = 1'b0;
    data  = '0;
    for (int p = 0; p < 2; p++) begin
      base = {job_desc.reference_header_base[p], 12'h000};
      if (addr >= base && addr < base + 40'h1_0000) begin
        int row;
        int first;
        offset = addr - base;
        row = int'(offset[15:7]);
        first = int'(offset[6:4]) + beat;
        for (int i = 0; i < 8; i++) data[16*i+:16] = make_header(p, row, 8 * first + i);
        error = header_error(p, row);
        drop  = header_drop(p, row);
        return data;
      end
      base = {job_desc.reference_data_base[p], 12'h000};
      if (addr >= base && addr < base + 40'h80_0000) begin
        int row;
        int col;
        offset = addr - base;
        row = int'(offset[22:14]);
        col = int'(offset[13:8]);
        error = data_error(p, row, col);
        drop = data_drop(p, row, col);
        return record_word(p, row, col, int'(offset[7:4]) + beat);
      end
    end
    fail($sformatf("read outside the reference surfaces: %h", addr));
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      // The lost reads' timers stand still while RREADY is low, so the held
      // beats move with them
      if (burst_resume >= 0 && cycle < burst_resume && !m_axi_rready) begin
        foreach (responses[i]) begin
          if (responses[i].resume == burst_resume || responses[i].resume == burst_resume + 2) begin
            responses[i].resume++;
            responses[i].due++;
          end
        end
        burst_resume++;
      end

      if (m_axi_arvalid && m_axi_arready) begin
        response_t response;
        bit error;
        bit drop;
        bit burst_drop;
        if (m_axi_arsize != AXI_SIZE_16 || m_axi_arburst != AXI_BURST_INCR)
          fail("AR size or burst");
        if ($test$plusargs("trace"))
          $display("%0d AR id %h addr %h len %0d", cycle, m_axi_arid, m_axi_araddr, m_axi_arlen);
        foreach (responses[i]) begin
          if (responses[i].id == m_axi_arid && !responses[i].replay)
            fail($sformatf("AR reuses outstanding ID %h", m_axi_arid));
        end
        void'(dram_beat(m_axi_araddr, 0, error, drop));
        response = '{
            id: m_axi_arid,
            addr: m_axi_araddr,
            len: int'(m_axi_arlen) + 1,
            sent: 0,
            due: cycle + 20 + extra_latency + ($urandom % 60),
            error: error,
            late: drop,
            near_timeout: 1'b0,
            replay: 1'b0,
            echo: 1'b0,
            hold: int'(m_axi_arlen) + 1,
            resume: 0,
            flight: 1'b0
        };
        ar_count++;
        foreach (responses[i]) begin
          if (responses[i].echo && responses[i].id == m_axi_arid && responses[i].sent != 0)
            echoes_across++;
        end
        if (drop) begin
          response.due = cycle + read_timeout + 40 + ($urandom % 40);
          late_count++;
        end else if (edge_mode && chance(10)) begin
          int offset;
          offset = int'($urandom % 25) - 12;
          response.due = cycle + read_timeout + offset;
          response.near_timeout = 1'b1;
          mark_edge(m_axi_araddr);
          if (offset < 0) edge_early++;
          else edge_late++;
        end
        burst_drop = 1'b0;
        if (burst_count > 0) burst_read(response, burst_drop);
        if (flight_mode) flight_read(response);
        if (line_hold_mode && line_hold_id < 0 && m_axi_arlen == 8'd0
            && m_axi_araddr == line_address(
                LINE_FIRST
            )) begin
          response.hold = 0;
          response.resume = HELD_ON;
          line_hold_id = int'(m_axi_arid);
        end

        // A lost response never comes back, so its tracker leaves quarantine
        // by the second timeout
        if (!(drop && $test$plusargs("lost")) && !burst_drop) responses.push_back(response);
      end
      // Duplicate of the pending ID's last response, sent ahead of its AR
      if (m_axi_arvalid && !m_axi_arready && !replay_active && replays_sent < replay_budget
          && finished.exists(
              int'(m_axi_arid)
          ) && (replay_id < 0 || replay_id == int'(m_axi_arid))) begin
        response_t response;
        response = finished[int'(m_axi_arid)];
        response.sent = 0;
        response.due = cycle;
        response.error = 1'b0;
        response.replay = 1'b1;
        responses.push_back(response);
        replay_active  = 1'b1;
        replay_started = 1'b0;
        replays_sent++;
        if ($test$plusargs("trace"))
          $display(
              "%0d replay id %h addr %h len %0d", cycle, response.id, response.addr, response.len
          );
      end
      if (echo_waiting) m_axi_arready <= 1'b0;
      else
        m_axi_arready <= (burst_forming() || chance(
            80
        )) && (!replay_active || (replay_open && replay_started));

      if (m_axi_rvalid && m_axi_rready) begin
        presenting = 1'b0;
        if (line_window() && responses[present_index].id == line_hold_id) line_sent = cycle;
        responses[present_index].sent++;
        if (!responses[present_index].echo) begin
          if (responses[present_index].replay) replay_started = 1'b1;
        end else if (responses[present_index].sent == 1) begin
          responses[present_index].due = cycle + 10 + ($urandom % 21);
          echo_waiting = 1'b0;
        end
        if (responses[present_index].sent == responses[present_index].len) begin
          response_t copy;
          copy = responses[present_index];
          if (copy.flight) flight_left--;
          if (!copy.replay) finished[int'(copy.id)] = copy;
          else if (!copy.echo) replay_active = 1'b0;
          responses.delete(present_index);

          // Duplicate just behind the last beat
          if (!copy.replay && echoes_sent < echo_budget && copy.len > 1) begin
            copy.sent = 0;
            copy.due = cycle;
            copy.error = 1'b0;
            copy.replay = 1'b1;
            copy.echo = 1'b1;
            responses.push_front(copy);
            echoes_sent++;
            echo_waiting = 1'b1;
          end
        end
      end
      if (flight_at >= 0 && flight_release < 0 && flight_verify_id >= 0) flight_schedule();
      if (!presenting) begin
        int eligible[$];
        eligible.delete();
        foreach (responses[i]) begin
          bit older_same_id;
          older_same_id = 1'b0;

          // Beats of one ID stay in order once a duplicate can share it
          if (replay_open || echo_budget > 0)
            for (int j = 0; j < i; j++)
            if (responses[j].id == responses[i].id) older_same_id = 1'b1;
          if (responses[i].due <= cycle && !older_same_id
              && !(responses[i].sent >= responses[i].hold && cycle < responses[i].resume)
              && !(burst_window() && responses[i].resume == 0)
              && !(flight_window() && !responses[i].flight)
              && !(line_window() && responses[i].id != line_hold_id))
            eligible.push_back(i);
        end
        m_axi_rvalid <= 1'b0;
        if (eligible.size() != 0 && (echo_waiting || burst_window() || flight_window()
            || line_window() || chance(
                85
            ))) begin
          bit error;
          bit drop;
          present_index = echo_waiting ? 0
              : (burst_window() || flight_window() || line_window()) ? eligible[0]
              : eligible[$urandom%eligible.size()];
          if ($test$plusargs("trace"))
            $display(
                "%0d R pick %0d of %0d id %h addr %h sent %0d",
                cycle,
                present_index,
                responses.size(),
                responses[present_index].id,
                responses[present_index].addr,
                responses[present_index].sent
            );
          presenting = 1'b1;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= responses[present_index].id;
          m_axi_rdata <= dram_beat(
              responses[present_index].addr, responses[present_index].sent, error, drop
          );
          m_axi_rresp <= responses[present_index].error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          m_axi_rlast <= responses[present_index].sent == responses[present_index].len - 1;
        end
      end
    end
  end

  // No read may be presented after the abort, except one whose request was
  // taken on the abort's own edge
  longint abort_cycle = -1;
  bit ar_waiting = 1'b0;
  int late_ars = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
    end else begin
      if (m_axi_arvalid && !ar_waiting && abort_cycle >= 0 && cycle > abort_cycle + 2) begin
        late_ars++;
        fail($sformatf(
             "AR %h (%s) presented %0d cycles after the abort",
             m_axi_araddr,
             u_dut.u_tracker.ar_kind_q.name(),
             cycle - abort_cycle
             ));
      end
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
    end
  end

  // Decompressor models
  load_t loads[2][$];
  int routed_to[$];
  dispatch_t dispatched[$];
  int load_count[2];
  bit last_valid[2];
  tile_pos_t last_pos[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      dcp_fch_ready <= '0;
      dcp_fch_load_done <= '0;
      dcp_fch_mark_valid <= '0;
    end else begin
      dcp_fch_load_done  <= '0;
      dcp_fch_mark_valid <= '0;
      for (int d = 0; d < 2; d++) begin
        if (fch_dcp_valid[d] && dcp_fch_ready[d]) begin
          dispatch_t dispatch;
          dispatch = fch_dcp_dispatch[d];
          if (dispatch.shared && (!last_valid[d] || last_pos[d] != dispatch.pos))
            fail("shared with another tile");
          last_valid[d] = 1'b1;
          last_pos[d]   = dispatch.pos;
          dispatched.push_back(dispatch);
          if ($test$plusargs("trace"))
            $display(
                "%0d dispatch %0d/%0d/%0d to %0d source %s cause %s shared %0d",
                cycle,
                dispatch.pos.plane,
                dispatch.pos.row,
                dispatch.pos.col,
                d,
                dispatch.source.name(),
                dispatch.cause.name(),
                dispatch.shared
            );
          routed_to.push_back(d);
          if (!dispatch.shared && dispatch.source == SOURCE_RING)
            ring_loads_open[dispatch.pos.plane][dispatch.pos.row]++;
          if (!dispatch.shared && dispatch.source != SOURCE_CONCEAL) begin
            load_t load;
            load.dispatch = dispatch;
            load.words = 0;
            loads[d].push_back(load);
          end
        end
        if (rng_dcp_word_valid[d] || fch_dcp_word_valid[d]) begin
          load_word_t word;
          word = rng_dcp_word_valid[d] ? rng_dcp_word[d] : fch_dcp_word[d];
          if (rng_dcp_word_valid[d] && fch_dcp_word_valid[d]) fail("words from both sources");
          if (loads[d].size() == 0) begin
            fail($sformatf("decompressor %0d got a word with no load", d));
          end else begin
            load_t load;
            load = loads[d][0];
            if ((load.dispatch.source == SOURCE_RING) != rng_dcp_word_valid[d])
              fail("word from the wrong source");
            if (int'(word.index) * 4 != load.words) fail("quad out of order");
            for (int j = 0; j < 4; j++) begin
              int w;
              w = 4 * int'(word.index) + j;
              if (w < 2 * int'(load.dispatch.header.sectors) && word.data[j] != record_word(
                      load.dispatch.pos.plane, load.dispatch.pos.row, load.dispatch.pos.col, w
                  )) begin
                fail($sformatf(
                     "record word %0d of tile %0d/%0d/%0d from %s: got %h",
                     w,
                     load.dispatch.pos.plane,
                     load.dispatch.pos.row,
                     load.dispatch.pos.col,
                     load.dispatch.source.name(),
                     word.data[j][127:72]
                     ));
              end
            end
            loads[d][0].words += 4;
            if (word.last) begin
              if (loads[d][0].words < 2 * int'(load.dispatch.header.sectors))
                fail("record cut short");
              void'(loads[d].pop_front());
              if (load.dispatch.source == SOURCE_RING)
                ring_loads_open[load.dispatch.pos.plane][load.dispatch.pos.row]--;
              dcp_fch_load_done[d] <= 1'b1;
              if (load.dispatch.source == SOURCE_RING && marked_tile(load.dispatch.pos)) begin
                dcp_fch_mark_valid[d] <= 1'b1;
                dcp_fch_mark_pos[d]   <= load.dispatch.pos;
                dcp_fch_mark_cause[d] <= CAUSE_CRC;
              end

              // The flight tile's record disagrees with its header on every
              // decode, which conceals it, marks it and asks for a verify read
              if (load.dispatch.source == SOURCE_RING && flight_mode
                  && load.dispatch.pos == SWEEP_TILE) begin
                dcp_fch_mark_valid[d] <= 1'b1;
                dcp_fch_mark_pos[d]   <= load.dispatch.pos;
                dcp_fch_mark_cause[d] <= CAUSE_LENGTH;
                flight_decodes++;
              end

              // The ahead tile likewise, from either source. Only a ring
              // decode marks the tile.
              if (ahead_mode && load.dispatch.pos == ahead_tile) begin
                if (load.dispatch.source == SOURCE_RING) begin
                  dcp_fch_mark_valid[d] <= 1'b1;
                  dcp_fch_mark_pos[d]   <= load.dispatch.pos;
                  dcp_fch_mark_cause[d] <= CAUSE_LENGTH;
                  ahead_ring_decodes++;
                end
                ahead_decodes++;
              end
              load_count[d]++;
            end
          end
        end
        dcp_fch_ready[d] <= loads[d].size() < 2 && chance(70);
      end
    end
  end

  // Routes and faults
  fault_record_t faults[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (fch_apt_route_valid) begin
        route_count++;
        if (!(fch_dcp_valid[fch_apt_route_dcp] && dcp_fch_ready[fch_apt_route_dcp]))
          fail("route without a dispatch");
      end
      if (fch_job_fault_valid && job_fch_fault_ready) faults.push_back(fch_job_fault);
      if (fch_job_stale) stale_count++;
    end
    job_fch_fault_ready <= burst_count > 0 || chance(50);
  end

  // Rows being freed have no ring load outstanding, and dispatch goes on
  // while a long range is freed. A hit's wait runs from its queue entry to
  // its dispatch.
  int free_dispatches = 0;
  int longest_free = 0;
  int hit_wait = 0;
  longint entry_cycle[$];
  bit entry_hit[$];

  always @(posedge clk) begin
    if (rst_n && fch_rng_free_valid) begin
      int p;
      p = fch_rng_free_plane;
      for (int r = int'(rng_fch_tail_row[p]); r <= int'(fch_rng_free_upto); r++) begin
        if (ring_loads_open[p][r] != 0)
          fail($sformatf("plane %0d row %0d freed with a ring load outstanding", p, r));
      end
      if (int'(fch_rng_free_upto) - int'(rng_fch_tail_row[p]) > longest_free)
        longest_free = int'(fch_rng_free_upto) - int'(rng_fch_tail_row[p]);
      if (int'(fch_rng_free_upto) - int'(rng_fch_tail_row[p]) >= 100 && fch_apt_route_valid)
        free_dispatches++;
    end
    if (rst_n && u_dut.lookup_queue_valid) begin
      entry_cycle.push_back(cycle);
      entry_hit.push_back(
          u_dut.lookup_queue_entry.source == SOURCE_RING && !u_dut.lookup_queue_entry.wait_fill);
    end
    if (rst_n && fch_apt_route_valid && entry_cycle.size() != 0) begin
      if (entry_hit[0] && int'(cycle - entry_cycle[0]) > hit_wait)
        hit_wait = int'(cycle - entry_cycle[0]);
      void'(entry_cycle.pop_front());
      void'(entry_hit.pop_front());
    end
  end

  // Bandwidth events. Each index result gives the class the bench expects
  // for its request, and each AR handshake a record or header read, both
  // pulsed in the next cycle.
  typedef enum int {
    CLASS_HIT,
    CLASS_MERGED,
    CLASS_MISSED,
    CLASS_FAULTED
  } tile_class_e;

  tile_class_e class_expected[$];
  int class_counts[4];
  int record_reads_expected = 0;
  int record_sectors_expected = 0;
  int header_reads_expected = 0;
  int record_reads_seen = 0;
  int record_sectors_seen = 0;
  int header_reads_seen = 0;
  bit record_next = 1'b0;
  bit header_next = 1'b0;
  int sectors_next = 0;

  function automatic tile_class_e tile_class(index_result_t result);
    if (result.entry.state == ENTRY_FAULTED) return CLASS_FAULTED;
    if (result.in_window && result.entry.state == ENTRY_PRESENT) return CLASS_HIT;
    if (result.in_window && result.entry.state == ENTRY_INFLIGHT) return CLASS_MERGED;
    return CLASS_MISSED;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int flags;
      flags = int'(fch_job_event.tile_hit) + int'(fch_job_event.tile_merged)
          + int'(fch_job_event.tile_missed) + int'(fch_job_event.tile_faulted);
      if (flags > 1) fail("two tile classes in one event");
      if (flags == 1) begin
        tile_class_e seen;
        seen = fch_job_event.tile_hit ? CLASS_HIT : fch_job_event.tile_merged ? CLASS_MERGED
            : fch_job_event.tile_missed ? CLASS_MISSED : CLASS_FAULTED;
        class_counts[int'(seen)]++;
        if (class_expected.size() == 0) fail("tile event with no lookup");
        else if (class_expected.pop_front() != seen) fail($sformatf("tile event %s", seen.name()));
      end
      if (rng_fch_index_rd_valid) class_expected.push_back(tile_class(rng_fch_index_rd_result));

      if (fch_job_event.record_read != record_next || fch_job_event.header_read != header_next
          || (record_next && int'(fch_job_event.record_sectors) != sectors_next)) begin
        fail($sformatf(
             "read event record %b (%0d sectors) header %b, expected record %b (%0d) header %b",
             fch_job_event.record_read,
             fch_job_event.record_sectors,
             fch_job_event.header_read,
             record_next,
             sectors_next,
             header_next
             ));
      end
      record_reads_seen += int'(fch_job_event.record_read);
      header_reads_seen += int'(fch_job_event.header_read);
      if (fch_job_event.record_read) record_sectors_seen += int'(fch_job_event.record_sectors);

      // A record read is one of the data surfaces, two beats to a sector
      record_next = 1'b0;
      header_next = 1'b0;
      if (m_axi_arvalid && m_axi_arready) begin
        bit header;
        header = 1'b0;
        for (int p = 0; p < 2; p++) begin
          if (m_axi_araddr >= {job_desc.reference_header_base[p], 12'h000}
              && m_axi_araddr < {job_desc.reference_header_base[p], 12'h000} + 40'h1_0000)
            header = 1'b1;
        end
        header_next  = header;
        record_next  = !header;
        sectors_next = (int'(m_axi_arlen) + 1) / 2;
        if (header) header_reads_expected++;
        else begin
          record_reads_expected++;
          record_sectors_expected += sectors_next;
        end
      end
    end
  end

  // Verify reads. With +verify the decompressor side asks for verify reads of
  // three luma row 4 tiles as they are dispatched, and of four chroma row 0
  // tiles once that row has retired. A verify read that ends after its row
  // has retired must not mark the index, because the row slot may hold
  // another row by then.
  bit verify_mode;
  tile_pos_t verify_queue[2][$];
  tile_pos_t verify_sent[$];
  tile_pos_t verify_retired[$];
  bit verify_retired_queued = 1'b0;
  int verify_live_count = 0;
  int verify_marks = 0;

  initial verify_mode = $test$plusargs("verify");

  function automatic bit verify_tile(tile_pos_t pos);
    if (!verify_mode) return 1'b0;
    return (pos.plane == 0 && pos.row == 4 && pos.col < 3) || (pos.plane == 1 && pos.row == 0
        && pos.col < 4);
  endfunction

  function automatic logic [SECTORS_W-1:0] verify_sectors(tile_pos_t pos);
    return make_header(pos.plane, pos.row, pos.col).sectors;
  endfunction

  // The tile format CRC, one bit at a time, over the words the bench serves
  function automatic fault_cause_e verify_cause(tile_pos_t pos);
    logic [15:0] crc;
    logic [WORD_W-1:0] word;
    logic b;
    crc = 16'hffff ^ {pos.plane, pos.row, pos.col} ^ {REF_TAG, 8'h00};
    for (int w = 0; w < 2 * int'(verify_sectors(pos)); w++) begin
      word = record_word(pos.plane, pos.row, pos.col, w);
      for (int i = 0; i < WORD_W; i++) begin
        b   = (w == 0 && i >= 48 && i < 64) ? 1'b0 : word[i];
        crc = (crc[15] ^ b) ? ({crc[14:0], 1'b0} ^ 16'h1021) : {crc[14:0], 1'b0};
      end
    end
    word = record_word(pos.plane, pos.row, pos.col, 0);
    return (crc == word[63:48]) ? CAUSE_HEADER : CAUSE_LENGTH;
  endfunction

  function automatic bit retired_verify(tile_pos_t pos);
    foreach (verify_retired[i]) if (verify_retired[i] == pos) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dcp_fch_verify_valid <= '0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (dcp_fch_verify_valid[d] && fch_dcp_verify_ready[d]) begin
          verify_sent.push_back(dcp_fch_verify[d].pos);
          if (d == 1) verify_retired.push_back(dcp_fch_verify[d].pos);
          dcp_fch_verify_valid[d] <= 1'b0;
        end else if (!dcp_fch_verify_valid[d] && verify_queue[d].size() != 0 && chance(50)) begin
          dcp_fch_verify_valid[d] <= 1'b1;
          dcp_fch_verify[d] <= '{
              pos: verify_queue[d][0],
              sectors: verify_sectors(verify_queue[d][0])
          };
          void'(verify_queue[d].pop_front());
        end
      end
      if (verify_mode) begin
        for (int d = 0; d < 2; d++) begin
          if (fch_dcp_valid[d] && dcp_fch_ready[d] && !fch_dcp_dispatch[d].shared
              && fch_dcp_dispatch[d].source != SOURCE_CONCEAL && fch_dcp_dispatch[d].pos.plane == 0
              && verify_tile(
                  fch_dcp_dispatch[d].pos
              ) && verify_live_count < 3) begin
            verify_queue[0].push_back(fch_dcp_dispatch[d].pos);
            verify_live_count++;
          end
        end
        if (!verify_retired_queued && rng_fch_tail_row[1] != '0) begin
          for (int c = 0; c < 4; c++)
          verify_queue[1].push_back('{plane: 1'b1, row: '0, col: COL_W'(c)});
          verify_retired_queued = 1'b1;
        end
      end
      if (fch_rng_index_wr_valid && !fch_rng_index_wr_walk
          && fch_rng_index_wr_entry.state == ENTRY_FAULTED && verify_tile(
              fch_rng_index_wr_pos
          )) begin
        verify_marks++;
        if (retired_verify(fch_rng_index_wr_pos)) begin
          fail($sformatf("verify mark of retired tile 1/0/%0d", fch_rng_index_wr_pos.col));
        end
      end
    end
  end

  task automatic check_verify_reads();
    if (!verify_mode) return;
    if (!verify_retired_queued) fail("chroma row 0 never retired");
    if (verify_queue[0].size() != 0 || verify_queue[1].size() != 0 || dcp_fch_verify_valid != '0)
      fail("verify requests left unsent");
    foreach (verify_sent[i]) begin
      int found;
      found = 0;
      foreach (faults[j]) begin
        if (faults[j].pos == verify_sent[i]) begin
          found++;
          if (faults[j].cause != verify_cause(verify_sent[i]) || faults[j].tag != REF_TAG)
            fail($sformatf("verify record %p", faults[j]));
        end
      end
      if (found != 1) fail($sformatf("%0d records for verify request %0d", found, i));
    end
    $display("verify: %0d requests, %0d of them after retirement, %0d index marks",
             verify_sent.size(), verify_retired.size(), verify_marks);
    if (verify_sent.size() != 7) fail("not every verify request was sent");
  endtask

  // Codec pauses. With +pause the codec waits at job start and again after
  // its read of chroma row 3, and at the end of each wait every record that
  // fits in its plane's region, counted in raster order from the window's
  // first row, must have been read, and the header row of each such record.
  // Faulted headers take no ring space.
  localparam int PAUSE_CYCLES = 3000;
  bit record_read[2][MAX_HEIGHT][WIDTH];
  bit header_row_read[2][MAX_HEIGHT];

  always @(posedge clk) begin
    if (job_start) begin
      for (int p = 0; p < 2; p++)
      for (int r = 0; r < MAX_HEIGHT; r++) begin
        header_row_read[p][r] = 1'b0;
        for (int c = 0; c < WIDTH; c++) record_read[p][r][c] = 1'b0;
      end
    end
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      for (int p = 0; p < 2; p++) begin
        logic [DRAM_ADDR_W-1:0] offset;
        offset = m_axi_araddr - {job_desc.reference_header_base[p], 12'h000};
        if (m_axi_araddr >= {job_desc.reference_header_base[p], 12'h000} && offset < 40'h1_0000
            && m_axi_arlen == 8'd7)
          header_row_read[p][int'(offset[15:7])] = 1'b1;
        offset = m_axi_araddr - {job_desc.reference_data_base[p], 12'h000};
        if (m_axi_araddr >= {job_desc.reference_data_base[p], 12'h000} && offset < 40'h80_0000)
          record_read[p][int'(offset[22:14])][int'(offset[13:8])] = 1'b1;
      end
    end
  end

  task automatic check_pause(int pause);
    for (int p = 0; p < 2; p++) begin
      int used;
      int fitting;
      int missing;
      int rows_missing;
      int last;
      used = 0;
      fitting = 0;
      missing = 0;
      rows_missing = 0;
      last = first_row[p] + int'(job_desc.window_rows[p]);
      if (last > plane_rows(p)) last = plane_rows(p);
      for (int r = first_row[p]; r < last && used <= region_size(p); r++) begin
        bit row_checked;
        row_checked = 1'b0;
        for (int c = 0; c < WIDTH; c++) begin
          tile_header_t header;
          header = make_header(p, r, c);
          if (header_error(p, r) || header_drop(p, r) || header.mode == MODE_INVALID) continue;
          used += int'(header.sectors);
          if (used > region_size(p)) break;
          fitting++;
          if (!header_row_read[p][r] && !row_checked) begin
            if (rows_missing == 0)
              fail($sformatf(
                   "pause %0d: header row %0d/%0d holds records that fit and was not read",
                   pause,
                   p,
                   r
                   ));
            rows_missing++;
          end
          row_checked = 1'b1;
          if (!record_read[p][r][c]) begin
            if (missing == 0)
              fail($sformatf(
                   "pause %0d: record %0d/%0d/%0d fits in its region and was not read",
                   pause,
                   p,
                   r,
                   c
                   ));
            missing++;
          end
        end
      end
      $display("pause %0d: plane %0d window at row %0d, %0d of the %0d records that fit were read",
               pause, p, first_row[p], fitting - missing, fitting);
    end
  endtask

  initial begin
    request_gate = (pause_mode || sweep_at >= 0 || burst_count > 0 || flight_mode || ahead_mode
        || line_hold_mode) ? 0 : 32'h7fff_ffff;
    if (pause_mode) begin
      wait (job_active);
      repeat (PAUSE_CYCLES) @(posedge clk);
      check_pause(0);
      request_gate = 1;
      while (route_count < 1) @(posedge clk);
      repeat (PAUSE_CYCLES) @(posedge clk);
      check_pause(1);
      request_gate = 32'h7fff_ffff;
    end
  end

  // Sweep of the fill end hazard. The cycle the tracker ends the tile's fill
  // is F. The bench follows the tile's written pulse, its index write on the
  // port (W) and its dispatch, counts its record reads and keeps its index
  // writes other than the walk.
  longint sweep_fill_cycle = -1;
  longint sweep_written_cycle = -1;
  longint sweep_write_cycle = -1;
  longint sweep_lookup_cycle = -1;
  longint sweep_verify_taken = -1;
  string sweep_class = "none";
  int sweep_reads = 0;
  index_entry_t sweep_writes[$];
  longint sweep_write_cycles[$];

  function automatic bit sweep_record_read(logic [DRAM_ADDR_W-1:0] addr);
    logic [DRAM_ADDR_W-1:0] base;
    base = {job_desc.reference_data_base[0], 12'h000};
    return addr >= base && addr - base < 40'h80_0000
        && int'(addr[22:14] - base[22:14]) == int'(SWEEP_TILE.row)
        && int'(addr[13:8]) == int'(SWEEP_TILE.col);
  endfunction

  always @(posedge clk) begin
    if (rst_n && sweep_at >= 0) begin
      if (m_axi_arvalid && m_axi_arready && sweep_record_read(m_axi_araddr)) sweep_reads++;
      if (fch_rng_index_wr_valid && !fch_rng_index_wr_walk && fch_rng_index_wr_pos == SWEEP_TILE)
      begin
        sweep_writes.push_back(fch_rng_index_wr_entry);
        sweep_write_cycles.push_back(cycle);
        if (sweep_write_cycle < 0 && fch_rng_index_wr_entry.state != ENTRY_FAULTED)
          sweep_write_cycle = cycle;
      end
      if (u_dut.fill_end_ready && u_dut.fill_end_head.pos == SWEEP_TILE && sweep_written_cycle < 0)
        sweep_written_cycle = cycle;
    end
  end

  initial begin
    if (sweep_at >= 0) begin
      wait (job_active);
      do begin
        @(posedge clk);
        #0.2;
      end while (!(u_dut.fill_end && u_dut.tracker_event.pos == SWEEP_TILE));
      sweep_fill_cycle = cycle;
      repeat (sweep_at) begin
        @(posedge clk);
        #0.2;
      end

      // Lookup and marks in this cycle
      sweep_lookup_cycle = cycle;
      if (!fch_apt_ready) fail("codec request refused in the sweep cycle");
      apt_fch_valid = 1'b1;
      apt_fch_pos   = SWEEP_TILE;
      request_gate  = 1;
      if (sweep_mark) begin
        dcp_fch_mark_valid[0] = 1'b1;
        dcp_fch_mark_pos[0]   = SWEEP_TILE;
        dcp_fch_mark_cause[0] = CAUSE_CRC;
      end
      if (sweep_verify) begin
        force u_dut.verify_mark_valid = 1'b1;
        force u_dut.verify_mark_pos = SWEEP_TILE;
        force u_dut.verify_mark_cause = CAUSE_LENGTH;
      end
      #0.1;
      if (!fch_rng_index_rd_valid) fail("no index read in the sweep cycle");

      // The lookup's class two cycles later. The verify mark is held until
      // the edge that takes it.
      for (int c = 0; c < 2; c++) begin
        bit taken;
        taken = sweep_verify && sweep_verify_taken < 0 && u_dut.verify_mark_ready;
        @(posedge clk);
        #0.2;
        if (taken) begin
          release u_dut.verify_mark_valid;
          release u_dut.verify_mark_pos;
          release u_dut.verify_mark_cause;
          sweep_verify_taken = cycle;
        end
      end
      if (!u_dut.lookup_queue_valid || u_dut.lookup_queue_entry.pos != SWEEP_TILE) begin
        fail("sweep lookup result missing");
      end else begin
        queue_entry_t entry;
        entry = u_dut.lookup_queue_entry;
        if (entry.source == SOURCE_RING) sweep_class = entry.wait_fill ? "merge" : "hit";
        else if (entry.source == SOURCE_MISS) sweep_class = "miss";
        else sweep_class = $sformatf("conceal %s", entry.cause.name());
      end
      while (sweep_verify && sweep_verify_taken < 0) begin
        bit taken;
        taken = u_dut.verify_mark_ready;
        @(posedge clk);
        #0.2;
        if (taken) begin
          release u_dut.verify_mark_valid;
          release u_dut.verify_mark_pos;
          release u_dut.verify_mark_cause;
          sweep_verify_taken = cycle;
        end
      end
      request_gate = 32'h7fff_ffff;
    end
  end

  // A lookup in the sweep is a hit or a merge, or, once the mark has been
  // written ahead of it, a concealment with the mark's cause. The tile is read
  // from DRAM once, and its index writes are the fill end and then the mark.
  task automatic check_sweep();
    string writes;
    fault_cause_e mark_cause;
    if (sweep_at < 0) return;
    writes = "";
    foreach (sweep_writes[i])
      writes = {
        writes,
        $sformatf(
            " %s/%s@F+%0d",
            sweep_writes[i].state.name(),
            sweep_writes[i].cause.name(),
            sweep_write_cycles[i] - sweep_fill_cycle
        )
      };
    $display(
        "sweep: lookup at F+%0d, fill end leaves the queue at F+%0d, index write at F+%0d (lookup %0d cycles from it), %s; %0d record reads; index writes%s",
        sweep_lookup_cycle - sweep_fill_cycle, sweep_written_cycle - sweep_fill_cycle,
        sweep_write_cycle - sweep_fill_cycle, sweep_lookup_cycle - sweep_write_cycle, sweep_class,
        sweep_reads, writes);
    if (sweep_fill_cycle < 0 || sweep_lookup_cycle < 0) fail("sweep never ran");
    if (sweep_reads != 1) fail($sformatf("sweep tile read %0d times", sweep_reads));
    mark_cause = sweep_mark ? CAUSE_CRC : CAUSE_LENGTH;
    if (sweep_class != "hit" && sweep_class != "merge"
        && !((sweep_mark || sweep_verify) && sweep_class == $sformatf(
            "conceal %s", mark_cause.name()
        )))
      fail($sformatf("sweep lookup was a %s", sweep_class));
    if (sweep_writes.size() != ((sweep_mark || sweep_verify) ? 2 : 1)
        || sweep_writes[0].state != ENTRY_PRESENT)
      fail("sweep tile index writes are not its fill end");
    else if ((sweep_mark || sweep_verify) && (sweep_writes[1].state != ENTRY_FAULTED
             || sweep_writes[1].cause != mark_cause))
      fail("sweep mark not written after the fill end");
  endtask

  // Flight checks. M is the cycle the tile's verify mark is taken. The bench
  // follows the fill's last beat into the tracker's event register, the
  // tile's index writes other than the walk, its lookups and dispatches, and
  // its verify requests. A verify mark stands for the rest of the job, so a
  // fill end written after it keeps the tile faulted with the mark's cause,
  // and every read of the tile is concealed with it.
  longint flight_mark = -1;
  longint flight_take = -1;
  longint flight_leave = -1;
  longint flight_fill_write = -1;
  fault_cause_e flight_cause = CAUSE_NONE;
  bit flight_in_stage = 1'b0;
  bit flight_requested = 1'b0;
  int flight_decodes_asked = 0;
  index_entry_t flight_writes[$];
  longint flight_write_cycles[$];
  bit flight_write_fill[$];
  string flight_classes[$];

  always @(posedge clk) begin
    if (rst_n && flight_mode) begin
      if (flight_mark < 0 && u_dut.verify_mark_valid && u_dut.verify_mark_ready
          && u_dut.verify_mark_pos == SWEEP_TILE) begin
        flight_mark = cycle;
        flight_cause = u_dut.verify_mark_cause;
        flight_in_stage = u_dut.u_prefetch.read_valid_q
            && u_dut.u_prefetch.read_stage_q.pos == SWEEP_TILE;
      end
      if (flight_take < 0 && u_dut.u_tracker.r_take && u_dut.u_tracker.r_last
          && u_dut.u_tracker.info_q[u_dut.u_tracker.r_tracker].kind == READ_FILL
          && u_dut.u_tracker.info_q[u_dut.u_tracker.r_tracker].pos == SWEEP_TILE)
        flight_take = cycle;
      if (flight_leave < 0 && u_dut.u_prefetch.read_leave
          && u_dut.u_prefetch.read_stage_q.pos == SWEEP_TILE)
        flight_leave = cycle;
      if (fch_rng_index_wr_valid && !fch_rng_index_wr_walk && fch_rng_index_wr_pos == SWEEP_TILE)
      begin
        flight_writes.push_back(fch_rng_index_wr_entry);
        flight_write_cycles.push_back(cycle);
        flight_write_fill.push_back(u_dut.index_write_fill_q);
        if (u_dut.index_write_fill_q && flight_fill_write < 0) flight_fill_write = cycle;
      end
      if (u_dut.lookup_queue_valid && u_dut.lookup_queue_entry.pos == SWEEP_TILE) begin
        queue_entry_t entry;
        entry = u_dut.lookup_queue_entry;
        if (entry.source == SOURCE_RING)
          flight_classes.push_back(entry.wait_fill ? "merge" : "hit");
        else if (entry.source == SOURCE_MISS) flight_classes.push_back("miss");
        else flight_classes.push_back($sformatf("conceal %s", entry.cause.name()));
      end

      // The verify requests, one once the fill waits for its last beat and
      // one for each ring decode
      if (flight_decodes > flight_decodes_asked) begin
        verify_queue[0].push_back(SWEEP_TILE);
        flight_decodes_asked++;
      end
      if (flight_at >= 0 && !flight_requested) begin
        foreach (responses[i]) begin
          if (responses[i].flight && int'(responses[i].id) == flight_fill_id
              && responses[i].sent == responses[i].len - 1) begin
            verify_queue[0].push_back(SWEEP_TILE);
            flight_requested = 1'b1;
          end
        end
      end
    end
  end

  initial begin
    if (flight_stage) begin
      wait (job_active);
      do begin
        @(posedge clk);
        #0.2;
      end while (!(u_dut.u_prefetch.write_leave && u_dut.u_prefetch.write_stage_q.read &&
                   u_dut.u_prefetch.write_stage_q.pos == SWEEP_TILE));
      @(posedge clk);
      #0.2;
      force u_dut.u_tracker.tracker_free = '0;
      force u_dut.verify_mark_valid = 1'b1;
      force u_dut.verify_mark_pos = SWEEP_TILE;
      force u_dut.verify_mark_cause = CAUSE_LENGTH;
      #0.1;
      while (1) begin
        bit taken;
        taken = u_dut.verify_mark_ready;
        @(posedge clk);
        #0.2;
        if (taken) break;
      end
      release u_dut.verify_mark_valid;
      release u_dut.verify_mark_pos;
      release u_dut.verify_mark_cause;
      repeat (flight_stage_at - 1) @(posedge clk);
      #0.2;
      release u_dut.u_tracker.tracker_free;
    end
  end

  // The codec goes on once the fill end and the mark are written, or after
  // 20,000 cycles so that the run ends and reports
  initial begin
    if (flight_mode) begin
      wait (job_active);
      while (!(flight_fill_write >= 0 && flight_mark >= 0) && cycle < 20000) @(posedge clk);
      repeat (5) @(posedge clk);
      request_gate = 32'h7fff_ffff;
    end
  end

  function automatic string flight_at_mark(longint at);
    if (at < 0 || flight_mark < 0) return "never";
    return $sformatf(
        "M%s%0d",
        at >= flight_mark ? "+" : "-",
        at >= flight_mark ? at - flight_mark : flight_mark - at
    );
  endfunction

  task automatic check_flight();
    string writes;
    string lookups;
    string stage;
    int requests_seen;
    int records;
    int fill_index;
    if (!flight_mode) return;
    writes = "";
    foreach (flight_writes[i]) begin
      string kind;
      kind = "";
      if (flight_write_fill[i]) kind = "fill ";
      writes = {
        writes,
        $sformatf(
            " %s%s/%s@%s",
            kind,
            flight_writes[i].state.name(),
            flight_writes[i].cause.name(),
            flight_at_mark(
                flight_write_cycles[i]
            )
        )
      };
    end
    requests_seen = 0;
    foreach (verify_sent[i]) if (verify_sent[i] == SWEEP_TILE) requests_seen++;
    records = 0;
    foreach (faults[i]) begin
      if (faults[i].pos == SWEEP_TILE) begin
        records++;
        if (faults[i].cause != verify_cause(SWEEP_TILE) || faults[i].tag != REF_TAG)
          fail($sformatf("flight tile record %s", faults[i].cause.name()));
      end
    end
    lookups = "";
    foreach (flight_classes[i]) lookups = {lookups, " ", flight_classes[i]};
    stage = "";
    if (flight_in_stage)
      stage = $sformatf(
          " (fill waiting for a tracker at M, leaving at %s)", flight_at_mark(flight_leave)
      );
    $display(
        "flight: verify mark %s at M, last beat taken at %s%s; index writes%s; lookups%s; %0d ring decodes, %0d verify requests, %0d records, %0d record reads",
        flight_cause.name(), flight_at_mark(flight_take), stage, writes, lookups, flight_decodes,
        requests_seen, records, flight_reads);

    // The arrangement the case is for
    if (flight_mark < 0 || flight_take < 0) begin
      fail("flight never reached its verify mark and the fill's last beat");
      return;
    end
    if (flight_stage && (!flight_in_stage || flight_leave != flight_mark + flight_stage_at))
      fail("flight arrangement not reached: the fill was not in the read stage from the mark on");
    if (flight_stage ? flight_cause != CAUSE_LENGTH : flight_cause != verify_cause(SWEEP_TILE))
      fail($sformatf("flight verify mark cause %s", flight_cause.name()));

    // The fill end keeps a mark written ahead of it
    fill_index = -1;
    foreach (flight_write_fill[i]) if (flight_write_fill[i] && fill_index < 0) fill_index = i;
    if (fill_index < 0) begin
      fail("flight tile fill end never written");
    end else begin
      if (fill_index > 0 && (flight_writes[fill_index].state != ENTRY_FAULTED
                             || flight_writes[fill_index].cause != flight_cause))
        fail($sformatf(
             "flight fill end wrote %s/%s over the verify mark",
             flight_writes[fill_index].state.name(),
             flight_writes[fill_index].cause.name()
             ));
      if (flight_writes[$].state != ENTRY_FAULTED || flight_writes[$].cause != flight_cause)
        fail("flight tile not left faulted with the mark's cause");
    end

    // Every read of the tile is concealed, so it is decoded and verified no more
    if (flight_classes.size() == 0) fail("flight tile never looked up");
    foreach (flight_classes[i])
      if (flight_classes[i] != $sformatf("conceal %s", flight_cause.name()))
        fail($sformatf("flight tile lookup %0d was a %s", i, flight_classes[i]));
    foreach (dispatched[i])
      if (dispatched[i].pos == SWEEP_TILE && dispatched[i].source != SOURCE_CONCEAL)
        fail($sformatf("flight tile dispatched from %s", dispatched[i].source.name()));
    if (flight_decodes != 0) fail($sformatf("flight tile decoded %0d times", flight_decodes));
    if (requests_seen != (flight_stage ? 0 : 1) || records != requests_seen)
      fail($sformatf("flight tile verified %0d times with %0d records", requests_seen, records));
    if (flight_reads != (flight_stage ? 1 : 2))
      fail($sformatf("flight tile record read %0d times", flight_reads));
  endtask

  // Ahead checks. M is the cycle the tile's first verify mark is taken and A
  // the cycle of the walk's index write of the tile. The bench keeps the
  // tile's index writes and lookups, and asks for a verify read after each
  // decode of the tile.
  longint ahead_mark = -1;
  longint ahead_walk = -1;
  longint ahead_fill_write = -1;
  fault_cause_e ahead_cause = CAUSE_NONE;
  bit ahead_in_slot = 1'b0;
  bit ahead_stalled = 1'b0;
  int ahead_decodes_asked = 0;
  index_entry_t ahead_writes[$];
  longint ahead_write_cycles[$];
  bit ahead_write_walk[$];
  bit ahead_write_fill[$];
  string ahead_classes[$];
  longint ahead_class_cycles[$];

  always @(posedge clk) begin
    if (rst_n && ahead_mode) begin
      if (ahead_mark < 0 && u_dut.verify_mark_valid && u_dut.verify_mark_ready
          && u_dut.verify_mark_pos == ahead_tile) begin
        ahead_mark = cycle;
        ahead_cause = u_dut.verify_mark_cause;
        ahead_in_slot = u_dut.slot_valid_q[ahead_tile.row[5:0]]
            && u_dut.slot_row_q[ahead_tile.row[5:0]] == ahead_tile.row;
      end
      if (fch_rng_index_wr_valid && fch_rng_index_wr_pos == ahead_tile) begin
        ahead_writes.push_back(fch_rng_index_wr_entry);
        ahead_write_cycles.push_back(cycle);
        ahead_write_walk.push_back(fch_rng_index_wr_walk);
        ahead_write_fill.push_back(u_dut.index_write_fill_q);
        if (fch_rng_index_wr_walk && ahead_walk < 0) ahead_walk = cycle;
        if (u_dut.index_write_fill_q && ahead_walk >= 0 && ahead_fill_write < 0)
          ahead_fill_write = cycle;
      end
      if (u_dut.lookup_queue_valid && u_dut.lookup_queue_entry.pos == ahead_tile) begin
        queue_entry_t entry;
        entry = u_dut.lookup_queue_entry;
        if (entry.source == SOURCE_RING) ahead_classes.push_back(entry.wait_fill ? "merge" : "hit");
        else if (entry.source == SOURCE_MISS) ahead_classes.push_back("miss");
        else ahead_classes.push_back($sformatf("conceal %s", entry.cause.name()));
        ahead_class_cycles.push_back(cycle);
      end
      if (ahead_decodes > ahead_decodes_asked) begin
        verify_queue[0].push_back(ahead_tile);
        ahead_decodes_asked++;
      end
    end
  end

  // The codec reads the tile once the luma walk has stopped, goes on once the
  // tile's verify mark is taken, and reads it again once the walk's fill end
  // of the tile is written. Each wait ends after 20,000 cycles at the latest,
  // so that the run ends and reports.
  initial begin
    if (ahead_mode) begin
      wait (job_active);
      repeat (3000) @(posedge clk);
      ahead_stalled = fch_rng_alloc_valid && !rng_fch_alloc_ready && !fch_rng_alloc_plane
          && fch_rng_alloc_row == ROW_W'(3);
      request_gate = 1;
      while (ahead_mark < 0 && cycle < 20000) @(posedge clk);
      repeat (5) @(posedge clk);
      request_gate = ahead_again;
      while (ahead_fill_write < 0 && cycle < 40000) @(posedge clk);
      repeat (5) @(posedge clk);
      request_gate = 32'h7fff_ffff;
    end
  end

  // Line hold. The second tile goes out once the first tile's line read is
  // held, and the line is let go K cycles after the second tile is taken.
  string line_meet = "never";
  bit line_held_used = 1'b0;

  initial begin
    if (line_hold_mode) begin
      wait (job_active);
      request_gate = 1;
      while (line_hold_id < 0 && cycle < 20000) @(posedge clk);
      request_gate = 2;
      while (line_second_taken < 0 && cycle < 20000) @(posedge clk);
      line_release = line_second_taken + line_hold_at;
      foreach (responses[i]) begin
        if (responses[i].id == line_hold_id) begin
          responses[i].due = line_release;
          responses[i].resume = line_release;
        end
      end
      while (route_count < 2 && cycle < 40000) @(posedge clk);
      request_gate = 32'h7fff_ffff;
    end
  end

  always @(posedge clk) begin
    if (rst_n && line_hold_mode) begin
      if (apt_fch_valid && fch_apt_ready && apt_fch_pos == LINE_SECOND && line_second_taken < 0)
        line_second_taken = cycle;
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        if (u_dut.u_miss.state_q[e] != u_dut.u_miss.MISS_FREE
            && u_dut.u_miss.pos_q[e] == LINE_SECOND) begin
          if (u_dut.u_miss.line_fire && u_dut.tracker_event.pos == LINE_FIRST
              && line_meet == "never") begin
            if (u_dut.u_miss.line_hold[e]) line_meet = "held by its lookup in flight";
            else if (u_dut.u_miss.line_late[e]) line_meet = "at its lookup result";
            else if (u_dut.u_miss.line_take[e]) line_meet = "waiting on the first read";
            else line_meet = "before its lookup";
          end
          if (u_dut.u_miss.lookup_pipe_valid_q[1] && int'(u_dut.u_miss.lookup_pipe_entry_q[1]) == e
              && u_dut.u_miss.beat_held_q[e] && hdr_fch_lookup.status == LOOKUP_ABSENT)
            line_held_used = 1'b1;
        end
      end
    end
  end

  function automatic string ahead_at(longint at);
    if (at < 0 || ahead_mark < 0) return "never";
    return $sformatf(
        "M%s%0d", at >= ahead_mark ? "+" : "-", at >= ahead_mark ? at - ahead_mark : ahead_mark - at
    );
  endfunction

  // A verify mark stands for the rest of the job, also when the walk reaches
  // the tile after it. The walk's fill end then writes the tile faulted with
  // the mark's cause, so no read after the walk decodes the record again.
  task automatic check_ahead();
    string writes;
    string lookups;
    string cause_text;
    string slot_text;
    string walk_text;
    int requests_seen;
    int records;
    longint fill_write;
    if (!ahead_mode) return;
    writes = "";
    foreach (ahead_writes[i]) begin
      string kind;
      kind = "";
      if (ahead_write_walk[i]) kind = "walk ";
      else if (ahead_write_fill[i]) kind = "fill ";
      writes = {
        writes,
        $sformatf(
            " %s%s/%s@%s",
            kind,
            ahead_writes[i].state.name(),
            ahead_writes[i].cause.name(),
            ahead_at(
                ahead_write_cycles[i]
            )
        )
      };
    end
    lookups = "";
    foreach (ahead_classes[i])
      lookups = {lookups, $sformatf(" %s@%s", ahead_classes[i], ahead_at(ahead_class_cycles[i]))};
    requests_seen = 0;
    foreach (verify_sent[i]) if (verify_sent[i] == ahead_tile) requests_seen++;
    records = 0;
    foreach (faults[i]) begin
      if (faults[i].pos == ahead_tile) begin
        records++;
        if (faults[i].cause != verify_cause(ahead_tile) || faults[i].tag != REF_TAG)
          fail($sformatf("ahead tile record %s", faults[i].cause.name()));
      end
    end
    slot_text = "not in";
    if (ahead_in_slot) slot_text = "in";
    walk_text = "not stopped";
    if (ahead_stalled) walk_text = "stopped at row 3";
    $display(
        "ahead: tile %0d/%0d/%0d, luma walk %s at the codec's first read, verify mark %s at M with the row %s its slot, walk write at %s; index writes%s; lookups%s; %0d decodes (%0d from the ring), %0d verify requests, %0d records",
        ahead_tile.plane, ahead_tile.row, ahead_tile.col, walk_text, ahead_cause.name(), slot_text,
        ahead_at(ahead_walk), writes, lookups, ahead_decodes, ahead_ring_decodes, requests_seen,
        records);

    // The arrangement the case is for
    if (ahead_mark < 0 || ahead_walk < 0) begin
      fail("ahead tile never marked or never walked");
      return;
    end
    if (!ahead_stalled) fail("ahead arrangement not reached: the luma walk had not stopped");
    if (ahead_walk < ahead_mark)
      fail("ahead arrangement not reached: the walk wrote the tile before its mark");
    if (ahead_in_slot != (ahead_tile.row == ROW_W'(3)))
      fail("ahead arrangement not reached: the row slot at the mark");
    if (ahead_cause != verify_cause(ahead_tile))
      fail($sformatf("ahead verify mark cause %s", ahead_cause.name()));

    // The walk's fill end keeps the mark
    fill_write = -1;
    foreach (ahead_writes[i]) begin
      if (ahead_write_fill[i] && ahead_write_cycles[i] == ahead_fill_write) begin
        fill_write = ahead_write_cycles[i];
        if (ahead_writes[i].state != ENTRY_FAULTED || ahead_writes[i].cause != ahead_cause)
          fail($sformatf(
               "ahead fill end wrote %s/%s over the verify mark",
               ahead_writes[i].state.name(),
               ahead_writes[i].cause.name()
               ));
      end
    end
    if (fill_write < 0) fail("ahead tile fill end never written");
    if (ahead_writes[$].state != ENTRY_FAULTED || ahead_writes[$].cause != ahead_cause)
      fail("ahead tile not left faulted with the mark's cause");

    // Reads after the walk merge and are concealed, or are concealed at lookup
    cause_text = $sformatf("conceal %s", ahead_cause.name());
    foreach (ahead_classes[i]) begin
      if (ahead_class_cycles[i] > ahead_walk + 3) begin
        if (ahead_classes[i] != "merge" && ahead_classes[i] != cause_text)
          fail($sformatf("ahead tile lookup %0d after the walk was a %s", i, ahead_classes[i]));
        else if (fill_write >= 0 && ahead_class_cycles[i] > fill_write + 3
                 && ahead_classes[i] != cause_text)
          fail($sformatf("ahead tile lookup %0d after its fill end was a %s", i, ahead_classes[i]));
      end
    end
    if (fill_write < 0 || ahead_class_cycles.size() == 0 || ahead_class_cycles[$] <= fill_write + 3)
      fail("ahead arrangement not reached: no read of the tile after its fill end");
    foreach (dispatched[i])
      if (dispatched[i].pos == ahead_tile && dispatched[i].source == SOURCE_RING)
        fail($sformatf("ahead tile dispatched from the ring"));
    if (ahead_ring_decodes != 0)
      fail($sformatf("ahead tile decoded %0d times from the ring", ahead_ring_decodes));
  endtask

  // Burst checks. F is the cycle D1's fill end is pushed. The fill ends are
  // expected to leave the queue in order, D1 with its pulse, each timeout as
  // soon as it is at the head and D2 with its pulse or, when that came while
  // a timeout was at the head, as soon as D2 is at the head. The index writes
  // follow in the same order, and both reads of D2's tile are released by it.
  longint burst_d1_push = -1;
  longint burst_d2_push = -1;
  longint burst_t_push[8] = '{default: -1};
  longint burst_d1_pulse = -1;
  longint burst_d2_pulse = -1;
  longint burst_d2_leave = -1;
  longint burst_x_written = -1;
  string burst_d2_head = "none";
  int burst_peak = 0;
  int burst_full_pushes = 0;
  tile_pos_t burst_write_pos[$];
  index_entry_t burst_write_entry[$];
  string burst_x_class[$];
  longint burst_x_dispatch[$];

  function automatic string burst_name(tile_pos_t pos);
    if (pos == burst_held_pos[0]) return "D1";
    if (pos == burst_held_pos[1]) return "D2";
    foreach (burst_lost[i]) if (pos == burst_lost[i]) return $sformatf("T%0d", i + 1);
    return "other";
  endfunction

  always @(posedge clk) begin
    if (rst_n && burst_count > 0 && burst_held == 2) begin
      if (u_dut.fill_end) begin
        string name;
        if ($countones(u_dut.fill_end_valid_q) > burst_peak)
          burst_peak = $countones(u_dut.fill_end_valid_q);
        if (u_dut.fill_end_valid_q[u_dut.fill_end_tail_q]) burst_full_pushes++;
        name = burst_name(u_dut.tracker_event.pos);
        if (name == "D1") burst_d1_push = cycle;
        else if (name == "D2") burst_d2_push = cycle;
        else if (name != "other") begin
          int t;
          t = name.substr(1, name.len() - 1).atoi() - 1;
          if (t < 8) burst_t_push[t] = cycle;
        end
      end
      if (rng_fch_fill_written && burst_d1_push >= 0) begin
        if (burst_d1_pulse < 0) begin
          burst_d1_pulse = cycle;
        end else if (burst_d2_pulse < 0) begin
          burst_d2_pulse = cycle;
          burst_d2_head = u_dut.fill_end_valid_q[u_dut.fill_end_head_q] ?
              burst_name(u_dut.fill_end_head.pos) : "empty";
        end
      end
      if (u_dut.fill_end_ready && u_dut.fill_end_head.pos == burst_held_pos[1]
          && burst_d2_leave < 0)
        burst_d2_leave = cycle;
      if (fch_rng_index_wr_valid && !fch_rng_index_wr_walk && burst_name(
              fch_rng_index_wr_pos
          ) != "other") begin
        burst_write_pos.push_back(fch_rng_index_wr_pos);
        burst_write_entry.push_back(fch_rng_index_wr_entry);
        if (fch_rng_index_wr_pos == burst_held_pos[1] && burst_x_written < 0)
          burst_x_written = cycle;
      end
      if (u_dut.lookup_queue_valid && u_dut.lookup_queue_entry.pos == burst_held_pos[1]) begin
        queue_entry_t entry;
        entry = u_dut.lookup_queue_entry;
        if (entry.source == SOURCE_RING) burst_x_class.push_back(entry.wait_fill ? "merge" : "hit");
        else if (entry.source == SOURCE_MISS) burst_x_class.push_back("miss");
        else burst_x_class.push_back("conceal");
      end
      for (int d = 0; d < 2; d++) begin
        if (fch_dcp_valid[d] && dcp_fch_ready[d] && fch_dcp_dispatch[d].pos == burst_held_pos[1])
          burst_x_dispatch.push_back(cycle);
      end
    end
  end

  // The codec goes on once D2's tile is written, or gives up after 500
  // cycles so that the run ends and reports
  initial begin
    if (burst_count > 0) begin
      wait (burst_resume >= 0);
      while (burst_x_written < 0 && cycle < burst_resume + 500) @(posedge clk);
      repeat (20) @(posedge clk);
      request_gate = 32'h7fff_ffff;
    end
  end

  function automatic string burst_at(longint at);
    if (at < 0) return "never";
    return $sformatf("F+%0d", at - burst_d1_push);
  endfunction

  task automatic check_burst();
    longint base;
    longint leave;
    string  order;
    string  expected;
    if (burst_count == 0) return;
    base  = burst_d1_push;
    order = "";
    foreach (burst_write_pos[i]) order = {order, " ", burst_name(burst_write_pos[i])};
    $display(
        "burst: D1 fill end at F, timeouts at %s..%s, D2 at %s; pulses at %s and %s (D2 pulse with %s at the head); D2 leaves at %s, index write at %s; index writes%s",
        burst_at(burst_t_push[0]), burst_at(burst_t_push[burst_count-1]), burst_at(burst_d2_push),
        burst_at(burst_d1_pulse), burst_at(burst_d2_pulse), burst_d2_head, burst_at(burst_d2_leave
        ), burst_at(burst_x_written), order);
    $display("burst: queue peak %0d entries, %0d pushes into a full queue; D2 tile lookups%s",
             burst_peak, burst_full_pushes, {
             " ", burst_x_class.size() != 0 ? burst_x_class[0] : "none",
             burst_x_class.size() > 1 ? {" ", burst_x_class[1]} : ""});
    if (burst_first_ar < 0 || burst_held != 2 || burst_d1_push < 0) begin
      fail("burst never formed");
      return;
    end

    // The arrangement the case is for
    for (int i = 0; i < burst_count; i++) begin
      if (burst_t_push[i] != base + i + 1)
        fail($sformatf("burst arrangement not reached: T%0d at %s", i + 1, burst_at(burst_t_push[i])
             ));
    end
    if (burst_d1_pulse != base + 4)
      fail($sformatf("burst arrangement not reached: D1 pulse at %s", burst_at(burst_d1_pulse)));
    if (burst_delay > 0 && burst_d2_pulse != burst_d1_pulse + burst_delay)
      fail($sformatf("burst arrangement not reached: D2 pulse at %s", burst_at(burst_d2_pulse)));

    // D2 leaves with its pulse or at the head, whichever is later
    leave = burst_d1_pulse + burst_count + 1;
    if (burst_d2_pulse > leave) leave = burst_d2_pulse;
    if (burst_d2_leave != leave)
      fail(
          $sformatf(
          "D2 left the fill end queue at %s, expected %s", burst_at(burst_d2_leave), burst_at(leave)
          ));
    if (burst_x_written != burst_d2_leave + 1 || burst_d2_leave < 0)
      fail("D2 index write not in the cycle after it left the queue");
    expected = " D1";
    for (int i = 0; i < burst_count; i++) expected = {expected, $sformatf(" T%0d", i + 1)};
    expected = {expected, " D2"};
    if (order != expected) fail($sformatf("burst index writes%s, expected%s", order, expected));
    foreach (burst_write_pos[i]) begin
      string name;
      name = burst_name(burst_write_pos[i]);
      if (name[0] == "T" && (burst_write_entry[i].state != ENTRY_FAULTED
                             || burst_write_entry[i].cause != CAUSE_READ_TIMEOUT))
        fail($sformatf("burst %s index entry not faulted by its timeout", name));
      if (name[0] == "D" && burst_write_entry[i].state != ENTRY_PRESENT)
        fail($sformatf("burst %s index entry not present", name));
    end

    // Both reads of D2's tile merge and are released by its fill end
    if (burst_x_class.size() < 2 || burst_x_class[0] != "merge" || burst_x_class[1] != "merge")
      fail("D2 tile reads did not both merge onto its fill");
    if (burst_x_dispatch.size() < 2) fail("D2 tile reads not both dispatched");
    foreach (burst_x_dispatch[i])
      if (burst_x_dispatch[i] <= burst_x_written) fail("D2 tile dispatched before its index write");
  endtask

  // Read ends, and idle held from the end of each drain
  bit settled = 1'b0;
  int idle_drops = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.tracker_event_fire && u_dut.tracker_event.last) end_count++;
    if (job_start) settled = 1'b0;
    if (settled && !fch_job_idle) begin
      if (idle_drops == 0) begin
        fail($sformatf(
             "idle dropped after the drain: tracker %b prefetch %b lookup %b dispatch %b miss %b",
             u_dut.tracker_idle,
             u_dut.prefetch_idle,
             u_dut.lookup_idle,
             u_dut.dispatch_idle,
             u_dut.miss_idle
             ));
      end
      idle_drops++;
    end
  end

  // Abort, with the reads then outstanding counted by kind, and the requests
  // still waiting for a tracker
  int abort_reads[5];
  int abort_busy;
  int abort_waiting;

  initial begin
    wait (rst_n);
    if (abort_at > 0) begin
      while (cycle < abort_at) @(posedge clk);

      // With +expect_waiting the abort waits, up to 2,000 cycles, for every
      // tracker busy and a request waiting, so the case does not depend on
      // the exact read timing
      if ($test$plusargs("expect_waiting")) begin
        for (int wait_cycle = 0; wait_cycle < 2000; wait_cycle++) begin
          int waiting;
          waiting = int'(u_dut.u_prefetch.read_valid_q);
          for (int e = 0; e < MISS_ENTRIES; e++)
          if (u_dut.u_miss.state_q[e] inside {3'd1, 3'd2, 3'd4}) waiting++;
          if (u_dut.u_tracker.busy_q == '1 && waiting > 0) break;
          @(posedge clk);
        end
      end
      job_abort <= 1'b1;
      abort_cycle = cycle;
      abort_busy  = 0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (u_dut.u_tracker.busy_q[t]) begin
          abort_reads[int'(u_dut.u_tracker.info_q[t].kind)]++;
          abort_busy++;
        end
      end
      abort_waiting = int'(u_dut.u_prefetch.read_valid_q);
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        if (u_dut.u_miss.state_q[e] inside {3'd1, 3'd2, 3'd4}) abort_waiting++;
      end
    end
  end

  // Jobs, drain and final checks
  initial begin
    longint limit;
    limit = burst_count > 0 ? 40000 : 400000;
    wait (job_active);
    for (int job = 0; job < jobs; job++) begin
      if (job > 0) begin
        job_drain <= 1'b0;
        job_start <= 1'b1;
        @(posedge clk);
        job_start <= 1'b0;
      end
      request_limit = (job + 1) * request_count;
      while (route_count < request_limit && !(job_abort && route_count == sent) && cycle < limit)
      @(posedge clk);
      job_drain <= 1'b1;
      repeat (2) @(posedge clk);
      while (!fch_job_idle && cycle < limit) @(posedge clk);
      settled = fch_job_idle;
      repeat (20) @(posedge clk);
      if (!fch_job_idle) fail($sformatf("job %0d not idle after drain", job));
      if (job_abort) break;
    end
    // Late responses still come in after the last drain
    while (responses.size() != 0 && cycle < limit) @(posedge clk);
    repeat (40) @(posedge clk);
    if (!fch_job_idle) fail("not idle after the last late response");
    if (u_dut.u_tracker.busy_q != '0) fail("a tracker still busy at the end");
    if (end_count != ar_count) fail($sformatf("%0d reads issued, %0d ended", ar_count, end_count));
    if (route_count != sent) fail($sformatf("%0d of %0d requests routed", route_count, sent));
    if (!job_abort && route_count != jobs * request_count)
      fail($sformatf("%0d of %0d requests routed", route_count, jobs * request_count));
    for (int i = 0; i < dispatched.size() && !job_abort; i++) begin
      dispatch_t dispatch;
      fault_cause_e cause;
      dispatch = dispatched[i];
      cause = expected_cause(dispatch.pos.plane, dispatch.pos.row, dispatch.pos.col);
      if (marked_tile(
              dispatch.pos
          ) && dispatch.source == SOURCE_CONCEAL && dispatch.cause == CAUSE_CRC) begin
        marked++;
        continue;
      end
      if (verify_tile(dispatch.pos) && dispatch.source == SOURCE_CONCEAL) continue;
      if ((sweep_mark || sweep_verify || flight_mode) && dispatch.pos == SWEEP_TILE
          && dispatch.source == SOURCE_CONCEAL)
        continue;
      if (ahead_mode && dispatch.pos == ahead_tile && dispatch.source == SOURCE_CONCEAL) continue;
      if (dispatch.pos != requests[i%request_count]) begin
        fail($sformatf("dispatch %0d out of order", i));
      end else if (!dispatch.shared) begin
        if (cause == CAUSE_NONE && dispatch.source == SOURCE_CONCEAL) begin
          fail($sformatf("dispatch %0d concealed with cause %s", i, dispatch.cause.name()));
        end
        // A miss whose header reached the miss buffer before its row's header
        // row read failed keeps its data
        if (cause == CAUSE_HEADER_READ && dispatch.source == SOURCE_MISS
            && dispatch.cause == CAUSE_NONE) begin
          header_row_misses++;
          cause = CAUSE_NONE;
        end
        // A read of a tile whose fill times out that missed instead of
        // merging onto the fill reads its own record
        if (cause == CAUSE_READ_TIMEOUT && dispatch.source == SOURCE_MISS
            && dispatch.cause == CAUSE_NONE) begin
          lost_tile_misses++;
          cause = CAUSE_NONE;
        end
        if (cause != CAUSE_NONE && (dispatch.source != SOURCE_CONCEAL || dispatch.cause != cause)) begin
          fail($sformatf(
               "dispatch %0d of faulted tile %0d/%0d/%0d: %s %s, expected %s",
               i,
               dispatch.pos.plane,
               dispatch.pos.row,
               dispatch.pos.col,
               dispatch.source.name(),
               dispatch.cause.name(),
               cause.name()
               ));
        end
        if (cause == CAUSE_NONE && dispatch.header != make_header(
                dispatch.pos.plane, dispatch.pos.row, dispatch.pos.col
            )) begin
          fail($sformatf("dispatch %0d header", i));
        end
      end
    end
    check_verify_reads();
    check_sweep();
    check_flight();
    check_ahead();
    check_burst();
    foreach (faults[i]) begin
      fault_cause_e cause;
      if (verify_tile(faults[i].pos)) continue;
      if (flight_mode && faults[i].pos == SWEEP_TILE) continue;
      if (ahead_mode && faults[i].pos == ahead_tile) continue;
      cause = expected_cause(faults[i].pos.plane, faults[i].pos.row, faults[i].pos.col);
      if (faults[i].cause == CAUSE_READ_TIMEOUT
          && edge_tile[faults[i].pos.plane][faults[i].pos.row][faults[i].pos.col]) begin
        cause = CAUSE_READ_TIMEOUT;
      end
      if (faults[i].cause != cause || faults[i].tag != REF_TAG) begin
        fail($sformatf(
             "fault %s for tile %0d/%0d/%0d",
             faults[i].cause.name(),
             faults[i].pos.plane,
             faults[i].pos.row,
             faults[i].pos.col
             ));
      end
    end
    if (faults.size() == 0 && !job_abort) fail("no read faults logged");
    if (replay_budget > 0) begin
      $display("replay: %0d duplicates sent, %0d stale responses counted", replays_sent,
               stale_count);
      if (replays_sent == 0) fail("no duplicate sent");
      if (stale_count < replays_sent) fail("a duplicate was not counted as stale");

      // Every duplicate and every late response of a timed-out read is dropped
      if (replay_open && stale_count != replays_sent + late_count)
        fail($sformatf("%0d stale responses, %0d expected", stale_count, replays_sent + late_count
             ));
    end
    if (echo_budget > 0) begin
      $display("echo: %0d duplicates sent, %0d across a new AR of their ID, %0d stale responses",
               echoes_sent, echoes_across, stale_count);
      if (echoes_across == 0) fail("no duplicate went on across a new AR of its ID");
      if (stale_count != echoes_sent + late_count)
        fail($sformatf("%0d stale responses, %0d expected", stale_count, echoes_sent + late_count));
    end
    if (line_hold_mode) begin
      $display(
          "lines: tile 12/5 met the beat of its line %s, line let go %0d cycles after its request",
          line_meet, line_hold_at);
      if (line_hold_id < 0 || line_sent < 0) fail("line hold arrangement not reached");
      if (line_meet == "held by its lookup in flight" && !line_held_used)
        fail("the held line beat was not used on the absent lookup result");
    end
    if (real_ring) $display("ring: %0d cycles checked against the model", ring_checks);
    $display(
        "retire: longest free %0d rows, %0d dispatches during frees of 100 rows or more, longest hit wait %0d cycles",
        longest_free + 1, free_dispatches, hit_wait);
    if (tall_mode) begin
      if (skips[0] == 0 || tail_row[0] < 298) fail("the luma window never skipped the intra rows");
      if (real_ring && free_dispatches == 0) fail("no dispatch while the skipped rows were freed");
    end
    if (skip_mode) begin
      $display("skip: windows skipped %0d/%0d times, first rows %0d/%0d, tail rows %0d/%0d",
               skips[0], skips[1], first_row[0], first_row[1], tail_row[0], tail_row[1]);
      if (skips[0] == 0 || skips[1] == 0) fail("a window never skipped");
      if (tail_row[0] < 8 || tail_row[1] < 5) fail("skipped rows never retired");
      for (int p = 0; p < 2; p++) begin
        int walked;
        walked = 0;
        for (int r = skip_first[p]; r < plane_rows(p); r++) walked += walked_row[p][r];
        $display("skip: plane %0d walked %0d rows from row %0d", p, walked, skip_first[p]);
        if (walked == 0) fail($sformatf("plane %0d prefetch did not restart after the skip", p));
      end
    end
    if (job_abort) begin
      int concealed;
      concealed = 0;
      foreach (dispatched[i]) begin
        if (dispatched[i].slverr) begin
          concealed++;
          if (dispatched[i].source != SOURCE_CONCEAL) fail("slverr on a loaded dispatch");
        end
      end
      $display("abort: %0d dispatches concealed with slverr", concealed);
      $display("abort: outstanding fills %0d, misses %0d, header rows %0d, miss headers %0d",
               abort_reads[READ_FILL], abort_reads[READ_MISS_DATA], abort_reads[READ_HEADER_ROW],
               abort_reads[READ_MISS_HEADER]);
      $display("abort: %0d trackers busy, %0d requests waiting for a read, %0d ARs after it",
               abort_busy, abort_waiting, late_ars);
      if ($test$plusargs("expect_waiting") && (abort_busy != TRACKERS || abort_waiting == 0))
        fail("the abort did not find every tracker busy and a request waiting for one");
    end else if (marked == 0 && $test$plusargs("expect_mark")) begin
      fail("marked tile never concealed");
    end
    begin
      int ring;
      int miss;
      int conceal;
      int shared;
      ring = 0;
      miss = 0;
      conceal = 0;
      shared = 0;
      foreach (dispatched[i]) begin
        if (dispatched[i].shared) shared++;
        else if (dispatched[i].source == SOURCE_RING) ring++;
        else if (dispatched[i].source == SOURCE_MISS) miss++;
        else conceal++;
      end
      $display(
          "dispatches %0d: ring %0d, miss %0d, conceal %0d, shared %0d; faults %0d; stale %0d; cycles %0d",
          dispatched.size(), ring, miss, conceal, shared, faults.size(), stale_count, cycle);
      if (header_row_misses != 0)
        $display("header row: %0d misses of a failed row kept their data", header_row_misses);
      if (lost_tile_misses != 0)
        $display(
            "timeout: %0d reads of a timed-out fill's tile missed and kept their data",
            lost_tile_misses
        );
      if (!job_abort && (ring == 0 || miss == 0 || shared == 0))
        fail("a dispatch kind never occurred");
    end
    $display(
        "events: hit %0d, merged %0d, missed %0d, faulted %0d; record reads %0d (%0d sectors), header reads %0d",
        class_counts[CLASS_HIT], class_counts[CLASS_MERGED], class_counts[CLASS_MISSED],
        class_counts[CLASS_FAULTED], record_reads_seen, record_sectors_seen, header_reads_seen);
    if (class_counts.sum() != sent || class_expected.size() != 0)
      fail($sformatf("%0d tile events for %0d requests", class_counts.sum(), sent));
    if (record_reads_seen != record_reads_expected || header_reads_seen != header_reads_expected
        || record_sectors_seen != record_sectors_expected)
      fail($sformatf(
           "read events %0d records (%0d sectors) and %0d headers, expected %0d (%0d) and %0d",
           record_reads_seen,
           record_sectors_seen,
           header_reads_seen,
           record_reads_expected,
           record_sectors_expected,
           header_reads_expected
           ));
    $display("reads: %0d issued, %0d ended, %0d near their timeout (%0d early, %0d late)",
             ar_count, end_count, edge_early + edge_late, edge_early, edge_late);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
