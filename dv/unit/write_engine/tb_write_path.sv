// Write engine and header manager together against a DRAM write model

`timescale 1ns / 1ps

module tb_write_path;
  import bdn_pkg::*;

  localparam int unsigned TILES = 1 << $bits(tile_pos_t);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  job_desc_t job_desc;
  logic job_start = 1'b0;
  logic job_drain = 1'b0;
  logic job_abort = 1'b0;
  logic job_abort_issue;
  logic abort_request = 1'b0;
  logic abort_release = 1'b0;

  logic cmp_wre_valid;
  record_word_t cmp_wre_word;
  logic wre_cmp_ready;
  logic wre_hdr_valid;
  data_ack_t wre_hdr_ack;
  logic hdr_wre_ready;
  logic hdr_wre_valid;
  header_line_t hdr_wre_line;
  logic wre_hdr_ready;
  logic wre_hdr_done_valid;
  logic wre_hdr_done_ok;

  logic [DRAM_ID_W-1:0] m_axi_awid;
  logic [DRAM_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [DRAM_ID_W-1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;

  logic wre_job_fault_valid;
  fault_record_t wre_job_fault;
  logic job_wre_fault_ready = 1'b0;
  logic wre_job_idle;
  logic hdr_job_fault_valid;
  fault_record_t hdr_job_fault;
  logic hdr_job_idle;
  logic hdr_fch_lookup_valid;
  header_lookup_t hdr_fch_lookup;

  always #1.25 clk = !clk;

  // Abort as job control drives it. The issue gate closes in the cycle of the
  // CTRL write and the registered flag follows a cycle later. Both drop
  // together when the abort ends.
  assign job_abort_issue = job_abort || abort_request;

  always @(posedge clk) begin
    if (abort_request) begin
      job_abort <= 1'b1;
      abort_request <= 1'b0;
    end
    if (abort_release) begin
      job_abort <= 1'b0;
      abort_release <= 1'b0;
    end
  end

  bdn_write_engine u_write_engine (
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
      .wre_job_idle       (wre_job_idle)
  );

  bdn_header_mgr u_header_mgr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .job_drain           (job_drain),
      .job_abort           (job_abort),
      .wre_hdr_valid       (wre_hdr_valid),
      .wre_hdr_ack         (wre_hdr_ack),
      .hdr_wre_ready       (hdr_wre_ready),
      .hdr_wre_valid       (hdr_wre_valid),
      .hdr_wre_line        (hdr_wre_line),
      .wre_hdr_ready       (wre_hdr_ready),
      .wre_hdr_done_valid  (wre_hdr_done_valid),
      .wre_hdr_done_ok     (wre_hdr_done_ok),
      .fch_hdr_beat_valid  (1'b0),
      .fch_hdr_beat        ('0),
      .fch_hdr_lookup_valid(1'b0),
      .fch_hdr_lookup_pos  ('0),
      .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
      .hdr_fch_lookup      (hdr_fch_lookup),
      .hdr_job_fault_valid (hdr_job_fault_valid),
      .hdr_job_fault       (hdr_job_fault),
      .job_hdr_fault_ready (1'b1),
      .hdr_job_idle        (hdr_job_idle)
  );

  // Settings
  int seed = 1;
  int records = 400;
  int tile_span = 48;
  int gap_percent = 20;
  int stall_percent = 20;
  int error_percent = 0;
  int drop_percent = 0;
  int late_percent = 0;
  int raster = 0;
  int abort_at = -1;
  int abort_hold = 0;
  string abort_on = "";
  logic fault_aborts = 1'b0;
  logic pick_aborts = 1'b0;
  int min_cancels = 0;
  int aw_stall_percent = -1;
  int line_error_percent = -1;
  int switch_at = -1;
  int timeout_next = 0;
  int reset_at = -1;
  int resets = 0;
  int invalidate_percent = 5;
  int latency_min = 2;
  int latency_max = 80;
  longint stall_cycles = 0;
  int max_stall = -1;
  int timeout = 300;
  int spacing = 0;
  int hold_periods = 4;
  string script = "";
  int script_next = 0;
  int flood = 0;
  int min_owed = 0;
  int errors = 0;

  // Expected state, built from the stimulus and the DRAM model only
  typedef enum {
    RESULT_OKAY,
    RESULT_ERROR,
    RESULT_DROP,
    RESULT_LATE,
    RESULT_HELD
  } result_e;

  typedef struct {
    tile_header_t header;
    logic [WORD_W-1:0] words[MAX_WORDS];
    result_e results[$];
  } record_t;

  // Records of each tile in order, and the one its next burst belongs to
  record_t pending[TILES][$];
  int cursor[TILES];
  int tile_failed[TILES];
  int tile_lost[TILES];
  int seen_recovered[TILES];
  int seen_lost[TILES];
  result_e line_results[logic [DRAM_ADDR_W-1:0]][$];
  logic [DRAM_ADDR_W-1:0] line_order[$];
  tile_pos_t line_first[logic [DRAM_ADDR_W-1:0]];
  tile_header_t expected_header[TILES];
  logic header_known[TILES];
  logic header_doubtful[TILES];
  int expected_faults[string];
  int seen_faults[string];
  int expected_lost[string];
  int seen_lost_faults[string];
  logic [7:0] memory[logic [DRAM_ADDR_W-1:0]];
  int acks = 0;
  int lines_done = 0;
  int data_bursts = 0;
  int line_bursts = 0;

  function automatic string fault_key(tile_pos_t pos, fault_cause_e cause, logic recovered);
    return $sformatf("%0d/%0d/%0d %s %0d", pos.plane, pos.row, pos.col, cause.name(), recovered);
  endfunction

  function automatic tile_header_t make_header(tile_mode_e mode, int sectors, logic [7:0] tag);
    tile_header_t header;
    header = '0;
    header.mode = mode;
    header.sectors = SECTORS_W'(sectors);
    header.tag = tag;
    header.parity = ^header[14:0];
    return header;
  endfunction

  function automatic logic [DRAM_ADDR_W-1:0] data_addr(tile_pos_t pos);
    return {job_desc.target_data_base[pos.plane], 12'h000} + {pos.row, pos.col, 8'h00};
  endfunction

  function automatic logic [DRAM_ADDR_W-1:0] header_addr(tile_pos_t pos);
    return {job_desc.target_header_base[pos.plane], 12'h000} + 40'(2 * (64 * pos.row + pos.col));
  endfunction

  // IDs come from a pool, so a header line is told apart by its address
  function automatic logic header_burst(logic [DRAM_ADDR_W-1:0] addr);
    return addr[DRAM_ADDR_W-1:12] < job_desc.target_data_base[0];
  endfunction

  function automatic tile_pos_t data_tile(logic [DRAM_ADDR_W-1:0] addr);
    tile_pos_t pos;
    logic [DRAM_ADDR_W-1:0] offset;
    pos.plane = (addr[DRAM_ADDR_W-1:12] >= job_desc.target_data_base[1]);
    offset = addr - {job_desc.target_data_base[pos.plane], 12'h000};
    pos.row = offset[22:14];
    pos.col = offset[13:8];
    return pos;
  endfunction

  // Reset in mid-traffic, with every model reset alongside, and a record
  // offered in the first cycle after reset
  task automatic reset_models();
    @(negedge clk);
    cmp_wre_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int tile = 0; tile < TILES; tile++) begin
      pending[tile].delete();
      cursor[tile] = 0;
      header_known[tile] = 1'b0;
      header_doubtful[tile] = 1'b0;
      tile_failed[tile] = 0;
      tile_lost[tile] = 0;
      seen_recovered[tile] = 0;
      seen_lost[tile] = 0;
    end
    bursts.delete();
    burst_beat = 0;
    burst_data.delete();
    burst_strb.delete();
    responses.delete();
    line_results.delete();
    line_order.delete();
    line_first.delete();
    expected_faults.delete();
    seen_faults.delete();
    expected_lost.delete();
    seen_lost_faults.delete();
    memory.delete();
    foreach (forgotten_aw[id]) forgotten_aw[id] = -(longint'(1) << 40);
    acks = 0;
    lines_done = 0;
    resets++;
    rst_n = 1'b1;
  endtask

  // Abort requests from the falling edge. The end waits for the flag, so a
  // short abort still shows the units a cycle of job_abort.
  task automatic raise_abort();
    abort_request = 1'b1;
  endtask

  task automatic end_abort();
    if (job_abort) abort_release = 1'b1;
  endtask

  // The flood ends when the engine has been idle for ten write timeouts, so
  // that every ID has expired and the next writes take free IDs again
  task automatic end_flood();
    int waited;
    waited = 0;
    while (!wre_job_idle && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    repeat (10 * timeout) @(negedge clk);
    flood_active = 1'b0;
  endtask

  // The next job takes the engine once it is idle, with its own write timeout
  task automatic switch_job();
    int waited;
    waited = 0;
    while (!wre_job_idle && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    job_desc.write_timeout = TIMEOUT_W'(timeout_next);
    timeout = timeout_next;
  endtask

  // Record source
  task automatic send_records();
    tile_pos_t pos;
    record_t record;
    int mode_pick;
    int sectors;
    for (int index = 0; index < records; index++) begin
      if (index == abort_at) raise_abort();
      if (abort_hold != 0 && job_abort_issue) break;
      while (pick_aborts && job_abort_issue) @(negedge clk);
      if (index == switch_at) switch_job();
      if (index == reset_at) reset_models();
      if (flood > 0 && index == flood) end_flood();
      if (index != 0) repeat (spacing) @(negedge clk);
      pos = '0;
      if (raster != 0) begin
        pos.plane = (index >= records / 2);
        pos.row   = 9'((index % (records / 2)) / 64);
        pos.col   = 6'(index % 64);
      end else begin
        pos.plane = $urandom_range(0, 1);
        pos.row   = 9'($urandom_range(0, 3));
        pos.col   = 6'($urandom_range(0, tile_span / 4 - 1) + 16 * pos.row[0]);
      end
      mode_pick = $urandom_range(0, 99);
      if (mode_pick < invalidate_percent) begin
        record.header = make_header(MODE_INVALID, 0, job_desc.target_tag);
        sectors = 0;
      end else if (mode_pick < 30) begin
        record.header = make_header(MODE_CONSTANT, 1, job_desc.target_tag);
        sectors = 1;
      end else if (mode_pick < 45) begin
        record.header = make_header(MODE_RAW, 5, job_desc.target_tag);
        sectors = 5;
      end else begin
        sectors = $urandom_range(1, 5);
        record.header = make_header(MODE_COMPRESSED, sectors, job_desc.target_tag);
      end
      for (int word = 0; word < MAX_WORDS; word++) begin
        record.words[word] = {$urandom, $urandom, $urandom, $urandom};
      end
      if (sectors == 0) record.words[0] = '0;
      pending[pos].push_back(record);
      // Driven at the falling edge, where the ready of the coming edge is settled
      for (int word = 0; word < ((sectors == 0) ? 1 : 2 * sectors); word++) begin
        while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
        cmp_wre_valid = 1'b1;
        cmp_wre_word.pos = pos;
        cmp_wre_word.header = record.header;
        cmp_wre_word.data = record.words[word];
        cmp_wre_word.last = (sectors == 0) || (word == 2 * sectors - 1);
        while (!wre_cmp_ready) @(negedge clk);
        @(negedge clk);
        cmp_wre_valid = 1'b0;
        if (abort_hold == 0 && !pick_aborts) end_abort();
      end
    end
  endtask

  // DRAM write slave
  typedef struct {
    logic [DRAM_ID_W-1:0] id;
    logic [DRAM_ADDR_W-1:0] addr;
    int beats;
    longint number;
    longint aw_rise;
    logic aw_gated;
  } burst_t;

  typedef struct {
    longint due;
    logic [DRAM_ID_W-1:0] id;
    logic [1:0] resp;
    longint number;
  } response_t;

  // Writes not yet answered, by write number, for the owed figures
  typedef struct {
    logic [DRAM_ID_W-1:0] id;
    longint aw_cycle;
  } owed_t;

  burst_t bursts[$];
  int burst_beat = 0;
  logic [AXI_DATA_W-1:0] burst_data[$];
  logic [AXI_STRB_W-1:0] burst_strb[$];
  response_t responses[$];
  longint cycle = 0;
  longint write_number = 0;
  owed_t owed[longint];
  int owed_peak = 0;
  int shared_writes = 0;
  logic flood_active = 1'b0;
  longint aw_rise = 0;
  logic aw_gated = 1'b0;
  logic aw_waiting = 1'b0;
  logic issue_gate_q = 1'b0;

  // Retries cancelled in the pick stage, as the engine, the tracker and the ID
  // pool each see them
  // Record entries and line slots
  localparam int unsigned WRITES = RECORD_ENTRIES + 4;

  logic [WRITES-1:0] tracker_cancel;
  int pick_cancels = 0;
  int line_cancels = 0;
  int tracker_cancels = 0;
  int pool_cancels = 0;

  for (genvar write = 0; write < WRITES; write++) begin : g_tracker_cancel
    assign tracker_cancel[write] = u_write_engine.g_tracker[write].u_tracker.issue_cancel &&
        u_write_engine.g_tracker[write].u_tracker.retry_end;
  end

  // The owed count of a cancelled ID is checked a cycle later against the
  // writes on that ID that DRAM still owes, in the AW stage or in the pick
  // stage. Near the end of the reuse window the pool may or may not still
  // count a write, and a count of three stays until expiry, so those checks
  // are skipped.
  logic cancel_check_pending = 1'b0;
  logic [DRAM_ID_W-1:0] cancel_check_id;
  longint forgotten_aw[1<<DRAM_ID_W];
  int id_checks = 0;
  int id_checks_skipped = 0;

  function automatic void check_cancel_id();
    int expected;
    logic [1:0] owed_count;
    logic doubtful;
    if (cancel_check_pending) begin
      expected = 0;
      doubtful = (forgotten_aw[cancel_check_id] + 10 * longint'(timeout) > cycle);
      foreach (owed[number]) begin
        if (owed[number].id == cancel_check_id) begin
          expected++;
          if (owed[number].aw_cycle + 7 * longint'(timeout) < cycle) doubtful = 1'b1;
        end
      end
      expected += int'(m_axi_bvalid && (m_axi_bid == cancel_check_id));
      expected += int'(m_axi_awvalid && (m_axi_awid == cancel_check_id));
      expected += int'(u_write_engine.pick_valid_q &&
                       (u_write_engine.pick_id_q == cancel_check_id));
      owed_count = u_write_engine.u_id_pool.id_owed_q[cancel_check_id];
      if (doubtful || expected >= 3 || owed_count == 2'd3) begin
        id_checks_skipped++;
      end else begin
        id_checks++;
        if (owed_count != 2'(expected)) begin
          $display("ERROR: cancelled ID %0d owes %0d writes in the pool, DRAM owes %0d",
                   cancel_check_id, owed_count, expected);
          errors++;
        end
      end
      cancel_check_pending = 1'b0;
    end

    if (u_write_engine.pick_cancel) begin
      pick_cancels++;
      if (u_write_engine.pick_index_q >= RECORD_ENTRIES) line_cancels++;
      cancel_check_pending = 1'b1;
      cancel_check_id = u_write_engine.pick_id_q;
      owed_count = u_write_engine.u_id_pool.id_owed_q[cancel_check_id];
      if (owed_count == 2'd1 || owed_count == 2'd2) pool_cancels++;
    end
    tracker_cancels += $countones(tracker_cancel);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cmp_wre_valid && !wre_cmp_ready) stall_cycles <= stall_cycles + 1;
    if (rst_n) begin
      check_cancel_id();

      // AW, with the cycle its AWVALID rose and whether the issue gate was
      // closed when the AW stage loaded it
      if (m_axi_awvalid && !aw_waiting) begin
        aw_rise  = cycle;
        aw_gated = issue_gate_q;
      end
      aw_waiting   = m_axi_awvalid && !m_axi_awready;
      issue_gate_q = job_abort_issue;
      if (m_axi_awvalid && m_axi_awready) begin
        bursts.push_back('{id: m_axi_awid, addr: m_axi_awaddr, beats: m_axi_awlen + 1,
                         number: write_number, aw_rise: aw_rise, aw_gated: aw_gated});
        foreach (owed[number]) begin
          if (owed[number].id == m_axi_awid) begin
            shared_writes++;
            break;
          end
        end
        owed[write_number] = '{id: m_axi_awid, aw_cycle: cycle};
        write_number++;
        if (m_axi_awsize != AXI_SIZE_16 || m_axi_awburst != AXI_BURST_INCR) begin
          $display("ERROR: burst size or type %0d %0d", m_axi_awsize, m_axi_awburst);
          errors++;
        end
      end
      m_axi_awready <= ($urandom_range(0, 99) >= aw_stall_percent);

      // W, taken only behind an AW
      if (m_axi_wvalid && m_axi_wready) begin
        burst_data.push_back(m_axi_wdata);
        burst_strb.push_back(m_axi_wstrb);
        burst_beat++;
        if (m_axi_wlast != (burst_beat == bursts[0].beats)) begin
          $display("ERROR: WLAST at beat %0d of %0d", burst_beat, bursts[0].beats);
          errors++;
        end
        if (m_axi_wlast) begin
          finish_burst(bursts.pop_front());
          burst_beat = 0;
          burst_data.delete();
          burst_strb.delete();
        end
      end
      m_axi_wready <= (bursts.size() != 0) && ($urandom_range(0, 99) >= stall_percent);

      // B, in any order across IDs among due responses, and in issue order
      // within an ID
      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
      if (!m_axi_bvalid || m_axi_bready) begin
        int due[$];
        logic [(1<<DRAM_ID_W)-1:0] waiting;
        due.delete();
        waiting = '0;
        foreach (responses[index]) begin
          if (responses[index].due <= cycle && !waiting[responses[index].id]) due.push_back(index);
          waiting[responses[index].id] = 1'b1;
        end
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= responses[pick].id;
          m_axi_bresp <= responses[pick].resp;
          owed.delete(responses[pick].number);
          responses.delete(pick);
        end
      end

      // Writes owed a response, forgotten eight write timeouts after their AW
      begin
        longint gone[$];
        gone.delete();
        foreach (owed[number]) begin
          if (owed[number].aw_cycle + 8 * longint'(timeout) < cycle) gone.push_back(number);
        end
        foreach (gone[index]) begin
          forgotten_aw[owed[gone[index]].id] = owed[gone[index]].aw_cycle;
          owed.delete(gone[index]);
        end
        if (owed.num() > owed_peak) owed_peak = owed.num();
      end
    end else begin
      m_axi_bvalid <= 1'b0;
      owed.delete();
      aw_waiting = 1'b0;
      issue_gate_q = 1'b0;
      cancel_check_pending = 1'b0;
    end
  end

  function automatic result_e draw_result();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < error_percent) return RESULT_ERROR;
    if (pick < error_percent + drop_percent) return RESULT_DROP;
    if (pick < error_percent + drop_percent + late_percent) return RESULT_LATE;
    return RESULT_OKAY;
  endfunction

  // Scripted results of data bursts in issue order: O okay, E error, D
  // dropped, L late, H held for hold_periods write timeouts
  function automatic result_e script_result();
    byte code;
    code = script[script_next];
    script_next++;
    case (code)
      "E": return RESULT_ERROR;
      "D": return RESULT_DROP;
      "L": return RESULT_LATE;
      "H": return RESULT_HELD;
      default: return RESULT_OKAY;
    endcase
  endfunction

  // No second attempt is loaded into the AW stage while the issue gate is closed
  function automatic void check_retry(burst_t burst, int attempts);
    if (burst.aw_gated && attempts != 0) begin
      $display("ERROR: retry of %h presented at cycle %0d, after the abort closed the issue gate",
               burst.addr, burst.aw_rise);
      errors++;
    end
  endfunction

  task automatic finish_burst(burst_t burst);
    result_e result;
    // In a flood every write is dropped or held
    if (flood_active) result = ($urandom_range(0, 1) != 0) ? RESULT_HELD : RESULT_DROP;
    else if (!header_burst(burst.addr) && script_next < script.len()) result = script_result();
    else if (header_burst(burst.addr) && line_error_percent >= 0) begin
      result = ($urandom_range(0, 99) < line_error_percent) ? RESULT_ERROR : RESULT_OKAY;
    end else result = draw_result();
    if (!header_burst(burst.addr)) begin
      tile_pos_t pos;
      int index;
      pos = data_tile(burst.addr);
      data_bursts++;
      // The burst belongs to the first unfinished record whose data it carries
      index = cursor[pos];
      while (index < pending[pos].size() && (pending[pos][index].header.mode == MODE_INVALID ||
                                              pending[pos][index].words[0] !== burst_data[0])) begin
        index++;
      end
      if (index < pending[pos].size()) cursor[pos] = index;

      if (index >= pending[pos].size()) begin
        $display("ERROR: data burst for tile %0d/%0d/%0d with no record", pos.plane, pos.row,
                 pos.col);
        errors++;
        return;
      end
      if (burst.beats != 2 * pending[pos][index].header.sectors || burst.addr != data_addr(
              pos
          )) begin
        $display("ERROR: burst %h of %0d beats for tile %0d/%0d/%0d, expected %0d beats",
                 burst.addr, burst.beats, pos.plane, pos.row, pos.col,
                 2 * pending[pos][index].header.sectors);
        errors++;
      end
      for (int beat = 0; beat < burst.beats && beat < MAX_WORDS; beat++) begin
        if (burst_data[beat] !== pending[pos][index].words[beat] || burst_strb[beat] !== '1) begin
          $display("ERROR: tile %0d/%0d/%0d beat %0d data %h, expected %h", pos.plane, pos.row,
                   pos.col, beat, burst_data[beat], pending[pos][index].words[beat]);
          errors++;
        end
      end
      check_retry(burst, pending[pos][index].results.size());
      pending[pos][index].results.push_back(result);
      if (result == RESULT_OKAY || pending[pos][index].results.size() == 2) cursor[pos]++;
    end else begin
      line_bursts++;
      if (burst.beats != 1) begin
        $display("ERROR: header line of %0d beats", burst.beats);
        errors++;
      end
      check_retry(burst, line_results.exists(burst.addr) ? line_results[burst.addr].size() : 0);
      line_results[burst.addr].push_back(result);
      if (result == RESULT_OKAY || result == RESULT_LATE || result == RESULT_HELD) begin
        for (int byte_index = 0; byte_index < AXI_STRB_W; byte_index++) begin
          if (burst_strb[0][byte_index]) begin
            memory[burst.addr+DRAM_ADDR_W'(byte_index)] = burst_data[0][8*byte_index+:8];
          end
        end
      end
    end
    // A late answer comes after the timeout and must be ignored
    if (result == RESULT_LATE) begin
      responses.push_back('{due: cycle + longint'(timeout + $urandom_range(20, 100)),
                          id: burst.id, resp: AXI_RESP_OKAY, number: burst.number});
    end else if (result == RESULT_HELD) begin
      responses.push_back('{
                          due: cycle + longint'(hold_periods * timeout + $urandom_range(20, 100)),
                          id: burst.id, resp: AXI_RESP_OKAY, number: burst.number});
    end else if (result != RESULT_DROP) begin
      responses.push_back(
          '{due: cycle + longint'($urandom_range(latency_min, latency_max)), id: burst.id,
          resp: (result == RESULT_OKAY) ? AXI_RESP_OKAY : AXI_RESP_SLVERR, number: burst.number});
    end
  endtask

  // Data acknowledgements against the record and the DRAM results
  always @(posedge clk) begin
    if (rst_n && wre_hdr_valid && hdr_wre_ready) begin
      tile_pos_t pos;
      record_t record;
      tile_header_t expected;
      pos = wre_hdr_ack.pos;
      acks++;
      if (pending[pos].size() == 0) begin
        $display("ERROR: ack for tile %0d/%0d/%0d with no record", pos.plane, pos.row, pos.col);
        errors++;
      end else begin
        record = pending[pos].pop_front();
        if (cursor[pos] > 0) cursor[pos]--;
        expected = record.header;
        if (record.header.mode != MODE_INVALID && abort_at >= 0) begin
          // With abort a failed attempt may or may not be retried
          int failed;
          failed = 0;
          foreach (record.results[attempt]) failed += (record.results[attempt] != RESULT_OKAY);
          tile_failed[pos] += failed;
          if (failed == record.results.size()) begin
            result_e last;
            tile_lost[pos]++;
            expected = make_header(MODE_INVALID, 0, job_desc.target_tag);
            // The unrecovered record carries the last attempt's cause, also
            // when the abort stopped the retry
            last = (record.results.size() > 0) ? record.results[record.results.size()-1] :
                RESULT_DROP;
            expected_lost[fault_key(
                pos, (last==RESULT_ERROR)?CAUSE_WRITE_ERROR : CAUSE_WRITE_TIMEOUT, 1'b0
            )]++;
          end
        end else if (record.header.mode != MODE_INVALID) begin
          result_e first;
          result_e second;
          first = (record.results.size() > 0) ? record.results[0] : RESULT_DROP;
          if (first != RESULT_OKAY) begin
            expected_faults[fault_key(
                pos, (first==RESULT_ERROR)?CAUSE_WRITE_ERROR : CAUSE_WRITE_TIMEOUT, 1'b1
            )]++;
            second = (record.results.size() > 1) ? record.results[1] : RESULT_DROP;
            if (second != RESULT_OKAY) begin
              expected_faults[fault_key(
                  pos, (second==RESULT_ERROR)?CAUSE_WRITE_ERROR : CAUSE_WRITE_TIMEOUT, 1'b0
              )]++;
              expected = make_header(MODE_INVALID, 0, job_desc.target_tag);
            end
          end
        end
        if (wre_hdr_ack.header !== expected) begin
          $display("ERROR: ack for tile %0d/%0d/%0d header %h, expected %h", pos.plane, pos.row,
                   pos.col, wre_hdr_ack.header, expected);
          errors++;
        end
        expected_header[pos] = expected;
        header_known[pos] = 1'b1;
      end
    end
  end

  // Line outcomes against the DRAM results. The next write of a line waits
  // for this outcome, so every result held for the address belongs to it.
  always @(posedge clk) begin
    if (rst_n && wre_hdr_done_valid) begin
      logic [DRAM_ADDR_W-1:0] addr;
      result_e results[$];
      logic expected_ok;
      lines_done++;
      addr = line_order.pop_front();
      results = line_results[addr];
      line_results[addr].delete();
      expected_ok = (results.size() != 0) && (results[results.size()-1] == RESULT_OKAY);
      if (results.size() == 0 || results.size() > 2 ||
          (results.size() == 2 && results[0] == RESULT_OKAY) ||
          (abort_at < 0 && results.size() == 1 && results[0] != RESULT_OKAY)) begin
        $display("ERROR: line %h ended after %0d attempts", addr, results.size());
        errors++;
      end
      if (results.size() != 0 && results[0] != RESULT_OKAY) begin
        expected_faults[fault_key(line_first[addr], CAUSE_HEADER_WRITE, results.size()==2)]++;
      end
      if (results.size() == 2 && results[1] != RESULT_OKAY) begin
        expected_faults[fault_key(line_first[addr], CAUSE_HEADER_WRITE, 1'b0)]++;
      end
      // With abort every failed line logs exactly one unrecovered record,
      // whether or not its retry went out
      if (!expected_ok && abort_at >= 0) begin
        expected_lost[fault_key(line_first[addr], CAUSE_HEADER_WRITE, 1'b0)]++;
      end
      if (!expected_ok) begin
        for (int col = 0; col < 8; col++) begin
          tile_pos_t pos;
          pos = line_first[addr];
          pos.col = {pos.col[5:3], 3'(col)};
          header_doubtful[pos] = 1'b1;
        end
      end
      if (wre_hdr_done_ok !== expected_ok) begin
        $display("ERROR: line %h outcome %0d, expected %0d", addr, wre_hdr_done_ok, expected_ok);
        errors++;
      end
    end
  end

  // Lines in the order they were handed over, with their first held tile
  always @(posedge clk) begin
    if (rst_n && hdr_wre_valid && wre_hdr_ready) begin
      tile_pos_t pos;
      logic [DRAM_ADDR_W-1:0] offset;
      pos.plane = (hdr_wre_line.addr[DRAM_ADDR_W-1:12] >= job_desc.target_header_base[1]);
      offset = hdr_wre_line.addr - {job_desc.target_header_base[pos.plane], 12'h000};
      pos.row = offset[15:7];
      pos.col = {offset[6:4], 3'd0};
      for (int header = 7; header >= 0; header--) begin
        if (hdr_wre_line.strb[2*header]) pos.col[2:0] = 3'(header);
      end
      line_first[hdr_wre_line.addr] = pos;
      line_order.push_back(hdr_wre_line.addr);
    end
  end

  // The abort follows the first recovered fault of a record or a line write,
  // while its retry waits for the AW channel
  initial begin
    wait (fault_aborts);
    forever begin
      @(posedge clk);
      if (rst_n && wre_job_fault_valid && wre_job_fault.recovered &&
          ((wre_job_fault.cause == CAUSE_HEADER_WRITE) == (abort_on == "line"))) begin
        break;
      end
    end
    @(negedge clk);
    raise_abort();
  end

  // Pick mode: the abort comes while a retry waits in the pick stage, or in
  // the cycle the arbiter grants one, in turn. It ends once both units are
  // idle, and the record source waits for that between records.
  logic retry_in_pick;
  logic retry_granted;
  int   aborts = 0;

  assign retry_in_pick = u_write_engine.pick_valid_q &&
      u_write_engine.track_retry[u_write_engine.pick_index_q];
  assign retry_granted = u_write_engine.pick_load && ((u_write_engine.issue_grant &
      u_write_engine.track_issue_request & u_write_engine.track_retry) != '0);

  initial begin
    wait (pick_aborts);
    forever begin
      @(negedge clk);
      if (!rst_n || job_abort_issue) continue;
      if ((aborts % 2 == 0) ? retry_in_pick : retry_granted) begin
        raise_abort();
        aborts++;
        repeat (2) @(negedge clk);
        while (!(wre_job_idle && hdr_job_idle)) @(negedge clk);
        end_abort();
        @(negedge clk);
      end
    end
  end

  // Faults from both units
  always @(posedge clk) begin
    if (rst_n && wre_job_fault_valid && job_wre_fault_ready) begin
      seen_faults[fault_key(wre_job_fault.pos, wre_job_fault.cause, wre_job_fault.recovered)]++;
      if (wre_job_fault.cause != CAUSE_HEADER_WRITE) begin
        if (wre_job_fault.recovered) seen_recovered[wre_job_fault.pos]++;
        else begin
          seen_lost[wre_job_fault.pos]++;
          seen_lost_faults[fault_key(wre_job_fault.pos, wre_job_fault.cause, 1'b0)]++;
        end
      end else if (!wre_job_fault.recovered) begin
        seen_lost_faults[fault_key(wre_job_fault.pos, wre_job_fault.cause, 1'b0)]++;
      end
      if (wre_job_fault.tag != job_desc.target_tag) begin
        $display("ERROR: fault tag %h", wre_job_fault.tag);
        errors++;
      end
    end
    if (rst_n && hdr_job_fault_valid) begin
      $display("ERROR: header manager fault with no header reads");
      errors++;
    end
    job_wre_fault_ready <= ($urandom_range(0, 99) >= stall_percent);
  end

  // Final DRAM contents
  task automatic check_memory();
    int checked;
    int skipped;
    checked = 0;
    skipped = 0;
    for (int tile = 0; tile < TILES; tile++) begin
      tile_pos_t pos;
      logic [DRAM_ADDR_W-1:0] addr;
      tile_header_t stored;
      pos = tile_pos_t'(tile);
      if (!header_known[tile]) continue;
      if (header_doubtful[tile]) begin
        skipped++;
        continue;
      end
      addr = header_addr(pos);
      stored = {
        memory.exists(addr + 1) ? memory[addr+1] : 8'hxx, memory.exists(addr) ? memory[addr] : 8'hxx
      };
      if (stored !== expected_header[tile]) begin
        $display("ERROR: header of tile %0d/%0d/%0d is %h, expected %h", pos.plane, pos.row,
                 pos.col, stored, expected_header[tile]);
        errors++;
      end
      checked++;
    end
    $display("headers checked %0d, skipped after failed lines %0d", checked, skipped);
  endtask

  int fault_total = 0;

  task automatic compare_faults();
    foreach (seen_faults[key]) fault_total += seen_faults[key];
    if (abort_at >= 0) begin
      // Every lost record and every failed line logs one unrecovered fault,
      // and a record no more recovered faults than failed attempts
      for (int tile = 0; tile < TILES; tile++) begin
        if (seen_lost[tile] != tile_lost[tile] || seen_recovered[tile] > tile_failed[tile]) begin
          $display(
              "ERROR: tile %0d unrecovered faults %0d for %0d lost, recovered %0d for %0d failed",
              tile, seen_lost[tile], tile_lost[tile], seen_recovered[tile], tile_failed[tile]);
          errors++;
        end
      end
      foreach (expected_lost[key]) begin
        if (!seen_lost_faults.exists(key) || seen_lost_faults[key] != expected_lost[key]) begin
          $display("ERROR: fault %s expected %0d times, seen %0d", key, expected_lost[key],
                   seen_lost_faults.exists(key) ? seen_lost_faults[key] : 0);
          errors++;
        end
      end
      foreach (seen_lost_faults[key]) begin
        if (!expected_lost.exists(key)) begin
          $display("ERROR: unexpected fault %s (%0d)", key, seen_lost_faults[key]);
          errors++;
        end
      end
      return;
    end
    foreach (expected_faults[key]) begin
      if (!seen_faults.exists(key) || seen_faults[key] != expected_faults[key]) begin
        $display("ERROR: fault %s expected %0d times, seen %0d", key, expected_faults[key],
                 seen_faults.exists(key) ? seen_faults[key] : 0);
        errors++;
      end
    end
    foreach (seen_faults[key]) begin
      if (!expected_faults.exists(key)) begin
        $display("ERROR: unexpected fault %s (%0d)", key, seen_faults[key]);
        errors++;
      end
    end
  endtask

  longint start_cycle;
  longint send_cycles;

  initial begin
    int wait_cycles;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("records=%d", records));
    void'($value$plusargs("span=%d", tile_span));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("error=%d", error_percent));
    void'($value$plusargs("drop=%d", drop_percent));
    void'($value$plusargs("late=%d", late_percent));
    void'($value$plusargs("raster=%d", raster));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("abort_hold=%d", abort_hold));
    void'($value$plusargs("abort_on=%s", abort_on));
    void'($value$plusargs("min_cancels=%d", min_cancels));
    void'($value$plusargs("aw_stall=%d", aw_stall_percent));
    void'($value$plusargs("line_error=%d", line_error_percent));
    void'($value$plusargs("switch_at=%d", switch_at));
    void'($value$plusargs("timeout_next=%d", timeout_next));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("invalidate=%d", invalidate_percent));
    void'($value$plusargs("latency=%d", latency_max));
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("max_stall=%d", max_stall));
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("spacing=%d", spacing));
    void'($value$plusargs("hold_periods=%d", hold_periods));
    void'($value$plusargs("script=%s", script));
    void'($value$plusargs("flood=%d", flood));
    void'($value$plusargs("min_owed=%d", min_owed));
    void'($urandom(seed));
    if (aw_stall_percent < 0) aw_stall_percent = stall_percent;
    // An abort on a fault is checked as any abort is, and held to the end.
    // Pick mode ends each of its aborts itself.
    pick_aborts  = (abort_on == "pick");
    fault_aborts = (abort_on != "") && !pick_aborts;
    if (abort_on != "") begin
      abort_at   = records + 1;
      abort_hold = fault_aborts;
    end

    job_desc = '0;
    job_desc.width_tiles = 7'd64;
    job_desc.height_rows = 10'd16;
    job_desc.target_tag = 8'h5a;
    job_desc.reference_tag = 8'h33;
    job_desc.target_header_base[0] = 28'h0001000;
    job_desc.target_header_base[1] = 28'h0001010;
    job_desc.target_data_base[0] = 28'h0100000;
    job_desc.target_data_base[1] = 28'h0200000;
    job_desc.write_timeout = TIMEOUT_W'(timeout);
    flood_active = (flood > 0);
    cmp_wre_word = '0;
    cmp_wre_valid = 1'b0;
    foreach (forgotten_aw[id]) forgotten_aw[id] = -(longint'(1) << 40);
    for (int tile = 0; tile < TILES; tile++) begin
      header_known[tile] = 1'b0;
      cursor[tile] = 0;
      tile_failed[tile] = 0;
      tile_lost[tile] = 0;
      seen_recovered[tile] = 0;
      seen_lost[tile] = 0;
      header_doubtful[tile] = 1'b0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;

    start_cycle = cycle;
    send_records();
    send_cycles = cycle - start_cycle;

    // Drain, then wait for both units to go idle
    @(posedge clk);
    job_drain <= 1'b1;
    wait_cycles = 0;
    while (!(wre_job_idle && hdr_job_idle && !wre_hdr_done_valid) && wait_cycles < 200000) begin
      @(posedge clk);
      wait_cycles++;
    end
    // Held responses still come, and must change nothing
    while (responses.size() != 0 && wait_cycles < 200000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (4) @(posedge clk);
    if (!(wre_job_idle && hdr_job_idle)) begin
      $display("ERROR: not idle after drain (write engine %0d, header manager %0d)", wre_job_idle,
               hdr_job_idle);
      errors++;
    end
    for (int tile = 0; tile < TILES; tile++) begin
      if (pending[tile].size() != 0) begin
        $display("ERROR: tile %0d has %0d records never acknowledged", tile, pending[tile].size());
        errors++;
      end
    end
    check_memory();
    compare_faults();
    if (max_stall >= 0 && stall_cycles > max_stall) begin
      $display("ERROR: records stalled for %0d cycles, at most %0d allowed", stall_cycles,
               max_stall);
      errors++;
    end
    $display("records %0d, acks %0d, data bursts %0d, line bursts %0d, lines done %0d, faults %0d",
             records, acks, data_bursts, line_bursts, lines_done, fault_total);
    if (pick_aborts || pick_cancels != 0) begin
      $display("cancels in the pick stage %0d (%0d of lines), tracker %0d, ID pool %0d, aborts %0d",
               pick_cancels, line_cancels, tracker_cancels, pool_cancels, aborts);
      $display("cancelled IDs checked %0d, skipped %0d", id_checks, id_checks_skipped);
    end
    if (tracker_cancels != pick_cancels) begin
      $display("ERROR: %0d pick stage cancels, %0d ended in the tracker", pick_cancels,
               tracker_cancels);
      errors++;
    end
    if (pick_cancels < min_cancels || pool_cancels < min_cancels || id_checks < min_cancels) begin
      $display("ERROR: at least %0d cancels wanted in the pick stage, the ID pool and the checks",
               min_cancels);
      errors++;
    end
    if (owed_peak < min_owed) begin
      $display("ERROR: at most %0d writes owed at once, at least %0d wanted", owed_peak, min_owed);
      errors++;
    end
    $display("send cycles %0d, input stalled %0d, resets %0d", send_cycles, stall_cycles, resets);
    $display("writes owed at most %0d, writes on an ID with a write owed %0d", owed_peak,
             shared_writes);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $display("FAIL: watchdog");
    $finish;
  end

endmodule
