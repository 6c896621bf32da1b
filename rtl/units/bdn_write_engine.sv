// DRAM write channel for tile records and header lines. Records from the
// compressor are kept in a 16-entry buffer until DRAM answers them, written as
// one INCR burst each and retried once on an error or timeout. Their outcomes
// go to the header manager in record order. Header lines take four slots of
// their own on the same channel, and their outcomes also return in order.
// Every write takes an ID from the shared pool of bdn_write_id_pool.

module bdn_write_engine
  import bdn_pkg::*;
#(
    // The formal harness builds the engine smaller, the defaults give the block
    parameter int unsigned ENTRIES       = RECORD_ENTRIES,
    parameter int unsigned LINE_SLOTS    = 4,
    parameter int unsigned IDS           = 1 << DRAM_ID_W,
    // DRAM answers a write within this many write timeouts of its job or never
    parameter int unsigned REUSE_PERIODS = 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Only the bases, the target tag and the write timeout are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_desc_t                       job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            job_abort,
    input  logic                            job_abort_issue,
    input  logic                            cmp_wre_valid,
    input  record_word_t                    cmp_wre_word,
    output logic                            wre_cmp_ready,
    output logic                            wre_hdr_valid,
    output data_ack_t                       wre_hdr_ack,
    input  logic                            hdr_wre_ready,
    input  logic                            hdr_wre_valid,
    input  header_line_t                    hdr_wre_line,
    output logic                            wre_hdr_ready,
    output logic                            wre_hdr_done_valid,
    output logic                            wre_hdr_done_ok,
    output logic          [  DRAM_ID_W-1:0] m_axi_awid,
    output logic          [DRAM_ADDR_W-1:0] m_axi_awaddr,
    output logic          [            7:0] m_axi_awlen,
    output logic          [            2:0] m_axi_awsize,
    output logic          [            1:0] m_axi_awburst,
    output logic                            m_axi_awvalid,
    input  logic                            m_axi_awready,
    output logic          [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic          [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                            m_axi_wlast,
    output logic                            m_axi_wvalid,
    input  logic                            m_axi_wready,
    input  logic          [  DRAM_ID_W-1:0] m_axi_bid,
    // OKAY and EXOKAY both count as success
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [            1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            m_axi_bvalid,
    output logic                            m_axi_bready,
    output logic                            wre_job_fault_valid,
    output fault_record_t                   wre_job_fault,
    input  logic                            job_wre_fault_ready,
    output write_event_t                    wre_job_event,
    output logic                            wre_job_idle
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned LINE_SLOT_W = $clog2(LINE_SLOTS);
  localparam int unsigned WRITES = ENTRIES + LINE_SLOTS;
  localparam int unsigned WRITE_W = $clog2(WRITES);
  localparam int unsigned BUFFER_DEPTH = ENTRIES * MAX_WORDS;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned BURSTS = 4;
  localparam int unsigned BEATS = 3;
  localparam int unsigned BEAT_W = WRITE_W + 1 + AXI_STRB_W + AXI_DATA_W;

  typedef struct packed {
    logic [WRITE_W-1:0]      index;
    logic [WORD_INDEX_W-1:0] last_beat;
  } burst_t;

  typedef struct packed {
    logic [WRITE_W-1:0]    index;
    logic                  last;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  function automatic logic [BUFFER_ADDR_W-1:0] buffer_addr(input logic [ENTRY_W-1:0] entry,
                                                           input logic [WORD_INDEX_W-1:0] index);
    return BUFFER_ADDR_W'({entry, 3'b000}) + BUFFER_ADDR_W'({entry, 2'b00}) + BUFFER_ADDR_W'(index);
  endfunction

  // Tracker interface
  logic [WRITES-1:0] track_allocate;
  logic [WRITES-1:0] track_start_write;
  logic [WRITES-1:0] track_start_skip;
  logic [WRITES-1:0] track_issue_request;
  logic [WRITES-1:0] track_issue_grant;
  logic [WRITES-1:0] track_issue_cancel;
  logic [WRITES-1:0] track_retry;
  logic [WRITES-1:0] track_burst_push;
  logic [WRITES-1:0] track_burst_done;
  logic [WRITES-1:0] track_aw_done;
  logic [WRITES-1:0] track_fault_valid;
  fault_cause_e [WRITES-1:0] track_fault_cause;
  logic [WRITES-1:0] track_fault_recovered;
  logic [WRITES-1:0] track_fault_taken;
  logic [WRITES-1:0] track_outcome_valid;
  logic [WRITES-1:0] track_outcome_ok;
  logic [WRITES-1:0] track_outcome_taken;
  logic [WRITES-1:0] track_busy;
  // Line slots need no release event, only entries wait on each other
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WRITES-1:0] track_release;
  /* verilator lint_on UNUSEDSIGNAL */
  logic response_valid;
  logic response_error;
  logic response_single;

  // Free ID for the next issue
  logic [DRAM_ID_W-1:0] free_id;

  // Record entries
  tile_pos_t [ENTRIES-1:0] entry_pos_q;
  tile_header_t [ENTRIES-1:0] entry_header_q;
  logic [ENTRIES-1:0] entry_complete_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] entry_wait_q;
  logic [ENTRIES-1:0] entry_start;
  logic [ENTRIES-1:0] entry_same_tile;
  logic [ENTRIES-1:0] entry_released;

  logic running_q;

  // Record fill
  logic fill_active_q;
  logic [ENTRY_W-1:0] fill_entry_q;
  logic [WORD_INDEX_W-1:0] fill_index_q;
  logic [ENTRY_W-1:0] free_entry;
  logic any_free_entry;
  logic word_fire;
  logic [ENTRY_W-1:0] word_entry;
  logic [WORD_INDEX_W-1:0] word_index;

  // Header line slots
  header_line_t [LINE_SLOTS-1:0] line_q;
  tile_pos_t [LINE_SLOTS-1:0] line_pos_q;
  logic [LINE_SLOT_W-1:0] free_line;
  logic any_free_line;
  logic line_fire;
  // Only the low four bits of an offset inside a header buffer are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BASE_W-1:0] line_offset_luma;
  logic [BASE_W-1:0] line_offset_chroma;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_W-1:0] chroma_rows;
  logic [3:0] chroma_pages;
  tile_pos_t line_pos;
  logic order_pop_valid;
  logic [LINE_SLOT_W-1:0] order_head;
  logic order_pop;
  logic done_valid_q;
  logic done_ok_q;

  // Issue
  logic [WRITES-1:0] issue_grant;
  logic pick_load;
  logic pick_valid_q;
  logic [WRITE_W-1:0] pick_index_q;
  logic [DRAM_ID_W-1:0] pick_id_q;
  logic [WRITE_W-1:0] grant_index;
  logic pick_cancel;
  logic aw_advance;
  logic aw_load;
  logic aw_fire;
  logic aw_valid_q;
  logic [WRITE_W-1:0] aw_index_q;
  logic [DRAM_ID_W-1:0] aw_id_q;
  logic [DRAM_ADDR_W-1:0] aw_addr_q;
  logic [WORD_INDEX_W-1:0] aw_last_beat_q;
  write_event_t event_q;
  logic pick_is_line;
  logic [ENTRY_W-1:0] pick_entry;
  logic [LINE_SLOT_W-1:0] pick_line;
  tile_pos_t pick_pos;
  logic [BASE_W-1:0] pick_page;
  logic [DRAM_ADDR_W-1:0] pick_addr;
  logic [WORD_INDEX_W-1:0] pick_last_beat;

  // Write data
  burst_t burst_push_data;
  logic burst_push_ready;
  logic burst_pop_valid;
  burst_t burst_head;
  logic burst_pop;
  logic [$clog2(BURSTS+1)-1:0] burst_count;
  logic [WORD_INDEX_W-1:0] beat_index_q;
  logic read_issue;
  logic read_valid_q;
  logic [WRITE_W-1:0] read_index_q;
  logic read_last_q;
  logic [AXI_DATA_W-1:0] buffer_read_data;
  beat_t beat_push_data;
  logic beat_pop_valid;
  beat_t beat_head;
  logic beat_pop;
  logic [$clog2(BEATS+1)-1:0] beat_count;

  // Outputs to the header manager and job control
  logic ack_order_valid;
  logic [ENTRY_W-1:0] ack_order_head;
  logic [ENTRIES-1:0] ack_grant;
  logic ack_load;
  logic ack_valid_q;
  data_ack_t ack_q;
  data_ack_t ack_next;
  logic [WRITES-1:0] fault_grant;
  logic fault_load;
  logic fault_valid_q;
  fault_record_t fault_q;
  fault_record_t fault_next;

  // Trackers
  for (genvar write = 0; write < WRITES; write++) begin : g_tracker
    localparam fault_cause_e ErrorCause = (write < ENTRIES) ? CAUSE_WRITE_ERROR : CAUSE_HEADER_WRITE;
    localparam fault_cause_e TimeoutCause =
        (write < ENTRIES) ? CAUSE_WRITE_TIMEOUT : CAUSE_HEADER_WRITE;

    bdn_write_engine_tracker #(
        .ERROR_CAUSE  (ErrorCause),
        .TIMEOUT_CAUSE(TimeoutCause)
    ) u_tracker (
        .clk            (clk),
        .rst_n          (rst_n),
        .write_timeout  (job_desc.write_timeout),
        .job_abort      (job_abort),
        .allocate       (track_allocate[write]),
        .start_write    (track_start_write[write]),
        .start_skip     (track_start_skip[write]),
        .issue_request  (track_issue_request[write]),
        .issue_grant    (track_issue_grant[write]),
        .issue_cancel   (track_issue_cancel[write]),
        .retry          (track_retry[write]),
        .burst_push     (track_burst_push[write]),
        .burst_done     (track_burst_done[write]),
        .aw_done        (track_aw_done[write]),
        .issue_taken    (pick_load),
        .issue_id       (free_id),
        .response_valid (response_valid),
        .response_id    (m_axi_bid),
        .response_single(response_single),
        .response_error (response_error),
        .fault_valid    (track_fault_valid[write]),
        .fault_cause    (track_fault_cause[write]),
        .fault_recovered(track_fault_recovered[write]),
        .fault_taken    (track_fault_taken[write]),
        .outcome_valid  (track_outcome_valid[write]),
        .outcome_ok     (track_outcome_ok[write]),
        .outcome_taken  (track_outcome_taken[write]),
        .busy           (track_busy[write]),
        .release_pulse  (track_release[write])
    );
  end

  // Free entry and line slot
  always_comb begin
    free_entry     = '0;
    any_free_entry = 1'b0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!track_busy[entry]) begin
        free_entry     = ENTRY_W'(entry);
        any_free_entry = 1'b1;
      end
    end
    free_line     = '0;
    any_free_line = 1'b0;
    for (int slot = LINE_SLOTS - 1; slot >= 0; slot--) begin
      if (!track_busy[ENTRIES+slot]) begin
        free_line     = LINE_SLOT_W'(slot);
        any_free_line = 1'b1;
      end
    end
  end

  // Ports stay closed until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Record fill
  assign wre_cmp_ready = running_q && (fill_active_q || any_free_entry);
  assign word_fire     = cmp_wre_valid && wre_cmp_ready;
  assign word_entry    = fill_active_q ? fill_entry_q : free_entry;
  assign word_index    = fill_active_q ? fill_index_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
      fill_entry_q  <= '0;
      fill_index_q  <= '0;
    end else if (word_fire) begin
      fill_active_q <= !cmp_wre_word.last;
      fill_entry_q  <= word_entry;
      // Words past the buffer row land on its last word, so a malformed
      // record cannot spill into the next entry.
      if (fill_index_q != WORD_INDEX_W'(MAX_WORDS - 1)) fill_index_q <= word_index + 1'b1;
      if (cmp_wre_word.last) fill_index_q <= '0;
    end
  end

  // Entries of the same tile still in the buffer
  assign entry_released = track_release[ENTRIES-1:0];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_same_tile[entry] = track_busy[entry] && !entry_released[entry] &&
          (entry_pos_q[entry] == cmp_wre_word.pos);
      // The entry ahead may be gone while its acknowledgement still waits
      // for the header manager, and the data must not be written before that
      entry_start[entry] = entry_complete_q[entry] && (entry_wait_q[entry] == '0) &&
          !(ack_valid_q && (ack_q.pos == entry_pos_q[entry]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_complete_q <= '0;
      entry_wait_q     <= '0;
      entry_pos_q      <= '0;
      entry_header_q   <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entry_start[entry]) entry_complete_q[entry] <= 1'b0;
        if (entry_released != '0) entry_wait_q[entry] <= entry_wait_q[entry] & ~entry_released;
      end
      if (word_fire && !fill_active_q) begin
        entry_pos_q[word_entry]    <= cmp_wre_word.pos;
        entry_header_q[word_entry] <= cmp_wre_word.header;
        entry_wait_q[word_entry]   <= entry_same_tile;
      end
      if (word_fire && cmp_wre_word.last) entry_complete_q[word_entry] <= 1'b1;
    end
  end

  bdn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk         (clk),
      .read_enable (read_issue),
      .read_addr   (buffer_addr(burst_head.index[ENTRY_W-1:0], beat_index_q)),
      .read_data   (buffer_read_data),
      .write_enable(word_fire),
      .write_addr  (buffer_addr(word_entry, word_index)),
      .write_data  (cmp_wre_word.data)
  );

  // Header line slots
  assign wre_hdr_ready = running_q && any_free_line;
  assign line_fire = hdr_wre_valid && wre_hdr_ready;

  // The line carries only its address, so we recover its tile from the header
  // bases for the fault record. A line inside the chroma buffer (32 rows per
  // 4 KB page) is chroma and any other line is luma, which holds wherever the
  // two buffers sit as long as they do not overlap.
  assign chroma_rows = job_desc.height_rows[ROW_W:1];
  assign chroma_pages = 4'((chroma_rows + ROW_W'(31)) >> 5);
  assign line_offset_luma = hdr_wre_line.addr[DRAM_ADDR_W-1:12] -
      job_desc.target_header_base[PLANE_LUMA];
  assign line_offset_chroma = hdr_wre_line.addr[DRAM_ADDR_W-1:12] -
      job_desc.target_header_base[PLANE_CHROMA];

  always_comb begin
    line_pos.plane = (line_offset_chroma[BASE_W-1:4] == '0) &&
        (line_offset_chroma[3:0] < chroma_pages);
    line_pos.row = line_pos.plane ? {line_offset_chroma[3:0], hdr_wre_line.addr[11:7]} :
        {line_offset_luma[3:0], hdr_wre_line.addr[11:7]};
    line_pos.col = {hdr_wre_line.addr[6:4], 3'd0};
    for (int header = 7; header >= 0; header--) begin
      if (hdr_wre_line.strb[2*header]) line_pos.col[2:0] = 3'(header);
    end
  end

  always_ff @(posedge clk) begin
    if (line_fire) begin
      line_q[free_line]     <= hdr_wre_line;
      line_pos_q[free_line] <= line_pos;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bdn_fifo #(
      .WIDTH(LINE_SLOT_W),
      .DEPTH(LINE_SLOTS)
  ) u_line_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(line_fire),
      .push_data (free_line),
      .push_ready(),
      .pop_valid (order_pop_valid),
      .pop_data  (order_head),
      .pop_ready (order_pop),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Line outcomes in order
  assign order_pop = order_pop_valid && track_outcome_valid[ENTRIES+32'(order_head)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_ok_q    <= 1'b0;
    end else begin
      done_valid_q <= order_pop;
      if (order_pop) done_ok_q <= track_outcome_ok[ENTRIES+32'(order_head)];
    end
  end

  assign wre_hdr_done_valid = done_valid_q;
  assign wre_hdr_done_ok = done_ok_q;

  // Tracker starts
  always_comb begin
    track_allocate    = '0;
    track_start_write = '0;
    track_start_skip  = '0;
    if (word_fire && !fill_active_q) track_allocate[WRITE_W'(word_entry)] = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      track_start_write[entry] = entry_start[entry] && (entry_header_q[entry].mode != MODE_INVALID);
      track_start_skip[entry] = entry_start[entry] && (entry_header_q[entry].mode == MODE_INVALID);
    end
    if (line_fire) track_start_write[ENTRIES+32'(free_line)] = 1'b1;
  end

  // Issue order
  bdn_arbiter #(
      .N(WRITES)
  ) u_issue_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(track_issue_request),
      .advance(pick_load),
      .grant  (issue_grant)
  );

  always_comb begin
    grant_index = '0;
    for (int write = 0; write < WRITES; write++) begin
      if (issue_grant[write]) grant_index = WRITE_W'(write);
    end
  end

  // A retry still in the pick stage when the abort comes never reaches AW,
  // from the cycle of the CTRL write on. The abort only gates the AW stage load, and the pick stage frees as if
  // it had advanced, to keep the abort off the issue arbiter's path.
  assign pick_cancel = pick_valid_q && track_retry[pick_index_q] && job_abort_issue;
  assign aw_advance = pick_valid_q && (!aw_valid_q || m_axi_awready) && burst_push_ready;
  assign aw_load = aw_advance && !pick_cancel;
  assign pick_load = (!pick_valid_q || aw_advance) && (track_issue_request != '0);
  assign track_issue_grant = pick_load ? issue_grant : '0;

  always_comb begin
    track_issue_cancel = '0;
    if (pick_cancel) track_issue_cancel[pick_index_q] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_index_q <= '0;
    end else begin
      if (pick_load || aw_advance || pick_cancel) pick_valid_q <= pick_load;
      if (pick_load) pick_index_q <= grant_index;
    end
  end

  // The issue takes the free ID found in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pick_id_q <= '0;
    else if (pick_load) pick_id_q <= free_id;
  end

  // Write IDs
  bdn_write_id_pool #(
      .IDS          (IDS),
      .REUSE_PERIODS(REUSE_PERIODS)
  ) u_id_pool (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_timeout  (job_desc.write_timeout),
      .issue_taken    (pick_load),
      .pick_valid     (pick_valid_q),
      .pick_id        (pick_id_q),
      .cancel_valid   (pick_cancel),
      .cancel_id      (pick_id_q),
      .aw_valid       (aw_valid_q),
      .aw_id          (aw_id_q),
      .response_valid (response_valid),
      .response_id    (m_axi_bid),
      .free_id        (free_id),
      .response_single(response_single)
  );

  assign response_valid = m_axi_bvalid && m_axi_bready;

  // Burst address
  assign pick_is_line = (pick_index_q >= WRITE_W'(ENTRIES));
  assign pick_entry = pick_index_q[ENTRY_W-1:0];
  assign pick_line = LINE_SLOT_W'(pick_index_q - WRITE_W'(ENTRIES));
  assign pick_pos = entry_pos_q[pick_entry];
  assign pick_page = job_desc.target_data_base[pick_pos.plane] +
      BASE_W'({pick_pos.row, pick_pos.col[5:4]});

  always_comb begin
    if (pick_is_line) begin
      pick_addr      = line_q[pick_line].addr;
      pick_last_beat = '0;
    end else begin
      pick_addr      = {pick_page, pick_pos.col[3:0], 8'h00};
      pick_last_beat = {entry_header_q[pick_entry].sectors - 1'b1, 1'b1};
    end
  end

  assign aw_fire = aw_valid_q && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q     <= 1'b0;
      aw_index_q     <= '0;
      aw_id_q        <= '0;
      aw_addr_q      <= '0;
      aw_last_beat_q <= '0;
    end else begin
      if (aw_load || aw_fire) aw_valid_q <= aw_load;
      if (aw_load) begin
        aw_index_q     <= pick_index_q;
        aw_id_q        <= pick_id_q;
        aw_addr_q      <= pick_addr;
        aw_last_beat_q <= pick_last_beat;
      end
    end
  end

  // Traffic counter events, one per AW handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.record_write <= aw_fire && (aw_index_q < WRITE_W'(ENTRIES));
      event_q.header_write <= aw_fire && (aw_index_q >= WRITE_W'(ENTRIES));
      if (aw_fire) event_q.record_sectors <= aw_last_beat_q[WORD_INDEX_W-1:1] + 1'b1;
    end
  end

  assign wre_job_event = event_q;

  assign m_axi_awid    = aw_id_q;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = {4'h0, aw_last_beat_q};
  assign m_axi_awsize  = AXI_SIZE_16;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awvalid = aw_valid_q;

  always_comb begin
    track_aw_done    = '0;
    track_burst_push = '0;
    if (aw_fire) track_aw_done[aw_index_q] = 1'b1;
    if (aw_load) track_burst_push[pick_index_q] = 1'b1;
  end

  // Write bursts in AW order
  assign burst_push_data.index = pick_index_q;
  assign burst_push_data.last_beat = pick_last_beat;

  bdn_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURSTS)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_load),
      .push_data (burst_push_data),
      .push_ready(burst_push_ready),
      .pop_valid (burst_pop_valid),
      .pop_data  (burst_head),
      .pop_ready (burst_pop),
      .count     (burst_count)
  );

  // Buffer reads, at most as many in flight as the beat queue can take
  assign read_issue = burst_pop_valid && ((32'(beat_count) + 32'(read_valid_q)) < BEATS);
  assign burst_pop  = read_issue && (beat_index_q == burst_head.last_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= read_issue;
      if (read_issue) begin
        beat_index_q <= burst_pop ? '0 : beat_index_q + 1'b1;
        read_index_q <= burst_head.index;
        read_last_q  <= burst_pop;
      end
    end
  end

  always_comb begin
    beat_push_data.index = read_index_q;
    beat_push_data.last  = read_last_q;
    if (read_index_q >= WRITE_W'(ENTRIES)) begin
      beat_push_data.strb = line_q[LINE_SLOT_W'(read_index_q-WRITE_W'(ENTRIES))].strb;
      beat_push_data.data = line_q[LINE_SLOT_W'(read_index_q-WRITE_W'(ENTRIES))].data;
    end else begin
      beat_push_data.strb = '1;
      beat_push_data.data = buffer_read_data;
    end
  end

  // The read credit keeps the beat queue from overflowing
  /* verilator lint_off PINCONNECTEMPTY */
  bdn_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEATS)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_valid_q),
      .push_data (beat_push_data),
      .push_ready(),
      .pop_valid (beat_pop_valid),
      .pop_data  (beat_head),
      .pop_ready (m_axi_wready),
      .count     (beat_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign beat_pop     = beat_pop_valid && m_axi_wready;
  assign m_axi_wvalid = beat_pop_valid;
  assign m_axi_wdata  = beat_head.data;
  assign m_axi_wstrb  = beat_head.strb;
  assign m_axi_wlast  = beat_head.last;

  always_comb begin
    track_burst_done = '0;
    if (beat_pop && beat_head.last) track_burst_done[beat_head.index] = 1'b1;
  end

  // Write responses
  assign m_axi_bready   = 1'b1;
  assign response_error = m_axi_bresp[1];

  // Data acknowledgements leave in record order, so that the headers of a
  // row reach the header manager in codec order and fill whole lines
  /* verilator lint_off PINCONNECTEMPTY */
  bdn_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_ack_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(word_fire && !fill_active_q),
      .push_data (word_entry),
      .push_ready(),
      .pop_valid (ack_order_valid),
      .pop_data  (ack_order_head),
      .pop_ready (ack_load),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    ack_grant = '0;
    if (ack_order_valid && track_outcome_valid[32'(ack_order_head)]) begin
      ack_grant[ack_order_head] = 1'b1;
    end
  end

  always_comb begin
    ack_next = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (ack_grant[entry]) begin
        ack_next.pos = entry_pos_q[entry];
        if (track_outcome_ok[entry]) begin
          ack_next.header = entry_header_q[entry];
        end else begin
          ack_next.header.mode = MODE_INVALID;
          ack_next.header.tag = entry_header_q[entry].tag;
          ack_next.header.parity = header_parity(ack_next.header);
        end
      end
    end
  end

  assign ack_load = (!ack_valid_q || hdr_wre_ready) && (ack_grant != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
      ack_q       <= '0;
    end else begin
      if (ack_load || hdr_wre_ready) ack_valid_q <= ack_load;
      if (ack_load) ack_q <= ack_next;
    end
  end

  assign wre_hdr_valid = ack_valid_q;
  assign wre_hdr_ack   = ack_q;

  always_comb begin
    track_outcome_taken = '0;
    if (ack_load) track_outcome_taken[ENTRIES-1:0] = ack_grant;
    if (order_pop) track_outcome_taken[ENTRIES+32'(order_head)] = 1'b1;
  end

  // Fault records
  bdn_arbiter #(
      .N(WRITES)
  ) u_fault_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(track_fault_valid),
      .advance(fault_load),
      .grant  (fault_grant)
  );

  always_comb begin
    fault_next     = '0;
    fault_next.tag = job_desc.target_tag;
    for (int write = 0; write < WRITES; write++) begin
      if (fault_grant[write]) begin
        fault_next.recovered = track_fault_recovered[write];
        fault_next.cause     = track_fault_cause[write];
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (fault_grant[entry]) fault_next.pos = entry_pos_q[entry];
    end
    for (int slot = 0; slot < LINE_SLOTS; slot++) begin
      if (fault_grant[ENTRIES+slot]) fault_next.pos = line_pos_q[slot];
    end
  end

  assign fault_load = (!fault_valid_q || job_wre_fault_ready) && (track_fault_valid != '0);
  assign track_fault_taken = fault_load ? fault_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      fault_q       <= '0;
    end else begin
      if (fault_load || job_wre_fault_ready) fault_valid_q <= fault_load;
      if (fault_load) fault_q <= fault_next;
    end
  end

  assign wre_job_fault_valid = fault_valid_q;
  assign wre_job_fault = fault_q;

  // Idle
  assign wre_job_idle = (track_busy == '0) && !fill_active_q && !pick_valid_q && !aw_valid_q &&
      (burst_count == '0) && !read_valid_q && (beat_count == '0) && !ack_valid_q &&
      !fault_valid_q && !done_valid_q;

endmodule
