// Directed and random smoke bench for bdn_ring

`timescale 1ns / 1ps

module tb_ring;
  import bdn_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  job_desc_t job_desc;
  logic job_start;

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
  logic [CORRECTED_W-1:0] rng_job_ecc_corrected;

  always #1.25 clk = !clk;

  bdn_ring dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_desc               (job_desc),
      .job_start              (job_start),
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
      .rng_dcp_word_valid     (rng_dcp_word_valid),
      .rng_dcp_word           (rng_dcp_word),
      .rng_job_ecc_corrected  (rng_job_ecc_corrected)
  );

  int errors = 0;
  int free_cycles;

  // Reference window model
  localparam int BELOW_RUN = 4;

  int window_model[2];
  int below_run_model[2];
  index_result_t stream_expect[$];
  bit stream_check = 1'b0;
  longint stream_results = 0;
  int skips_model = 0;

  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endtask

  // Reference ring contents and region arithmetic
  logic [WORD_W-1:0] ring_model[RING_WORDS];
  int luma_size;

  function automatic int region_base(input int plane);
    return plane ? luma_size : 0;
  endfunction

  function automatic int region_size(input int plane);
    return plane ? RING_SECTORS - luma_size : luma_size;
  endfunction

  function automatic int record_word(input int plane, input int sector, input int index);
    int offset;
    offset = (sector - region_base(plane) + index / 2) % region_size(plane);
    return 2 * (region_base(plane) + offset) + index % 2;
  endfunction

  // Fill driver. Loads wait for the written pulse of the last record they
  // need, as the fetch engine's index write does.
  fill_word_t fill_queue[$];
  longint fills_done = 0;
  longint fills_pushed = 0;
  longint records_pushed = 0;
  longint records_written = 0;
  longint last_accepted[$];
  longint written_latency_max = 0;
  int fill_gap_percent = 0;

  always @(posedge clk) begin
    if (rst_n && rng_fch_fill_written) begin
      if (last_accepted.size() == 0) begin
        fail("written pulse with no last word accepted");
      end else begin
        longint latency;
        latency = cycle - last_accepted.pop_front();
        if (latency > written_latency_max) written_latency_max = latency;
      end
      records_written++;
    end
    if (rst_n && fch_rng_fill_valid && rng_fch_fill_ready && fch_rng_fill_word.last) begin
      last_accepted.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fch_rng_fill_valid <= 1'b0;
    end else begin
      logic hold;
      hold = fch_rng_fill_valid && !rng_fch_fill_ready;
      if (fch_rng_fill_valid && rng_fch_fill_ready) begin
        ring_model[record_word(fch_rng_fill_word.plane, fch_rng_fill_word.sector,
                               fch_rng_fill_word.index)] = fch_rng_fill_word.data;
        fills_done++;
        void'(fill_queue.pop_front());
      end
      if (!hold) begin
        if (fill_queue.size() != 0 && ($urandom_range(99) >= fill_gap_percent)) begin
          fch_rng_fill_valid <= 1'b1;
          fch_rng_fill_word  <= fill_queue[0];
        end else begin
          fch_rng_fill_valid <= 1'b0;
        end
      end
    end
  end

  // Load driver and quad checker
  typedef struct {
    load_request_t request;
    longint records_needed;
    longint issued;
    logic [MAX_WORDS-1:0][WORD_W-1:0] words;
    logic [MAX_WORDS-1:0] double_expected;
  } load_job_t;

  load_job_t load_queue[$];
  load_job_t expect_queue[DECOMPRESSORS][$];
  int quad_count[DECOMPRESSORS];
  longint loads_done = 0;
  longint latency_max = 0;
  longint latency_sum = 0;
  longint latency_count = 0;
  int expect_latency = 0;
  int corrected_words = 0;
  logic [RING_WORDS-1:0] double_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      fch_rng_load_valid <= 1'b0;
    end else begin
      logic hold;
      hold = fch_rng_load_valid && !rng_fch_load_ready;
      if (fch_rng_load_valid && rng_fch_load_ready) begin
        load_job_t job;
        job = load_queue.pop_front();
        job.issued = cycle;
        for (int i = 0; i < MAX_WORDS; i++) begin
          int address;
          address = record_word(job.request.plane, job.request.sector, i);
          job.words[i] = (i < 2 * job.request.sectors) ? ring_model[address] : '0;
          job.double_expected[i] = (i < 2 * job.request.sectors) && double_word[address];
        end
        expect_queue[job.request.target].push_back(job);
      end
      if (!hold) begin
        if (load_queue.size() != 0 && records_written >= load_queue[0].records_needed) begin
          fch_rng_load_valid   <= 1'b1;
          fch_rng_load_request <= load_queue[0].request;
        end else begin
          fch_rng_load_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) corrected_words += int'(rng_job_ecc_corrected);
    for (int unit = 0; unit < DECOMPRESSORS; unit++) begin
      if (rst_n && rng_dcp_word_valid[unit]) begin
        if (expect_queue[unit].size() == 0) begin
          fail($sformatf("unexpected quad on decompressor %0d", unit));
        end else begin
          load_job_t job;
          int quads;
          int quad;
          job   = expect_queue[unit][0];
          quads = (2 * job.request.sectors + 3) / 4;
          quad  = quad_count[unit];
          if (quad == 0) begin
            longint latency;
            latency = cycle - job.issued;
            latency_sum += latency;
            latency_count++;
            if (latency > latency_max) latency_max = latency;
            if (expect_latency != 0 && latency != expect_latency) begin
              fail($sformatf("first quad after %0d cycles, expected %0d", latency, expect_latency));
            end
          end
          if (rng_dcp_word[unit].index != 2'(quad)) begin
            fail($sformatf("quad index %0d, expected %0d", rng_dcp_word[unit].index, quad));
          end
          if (rng_dcp_word[unit].last != (quad == quads - 1)) begin
            fail($sformatf("quad last flag wrong on quad %0d of %0d", quad, quads));
          end
          for (int word = 0; word < QUAD_WORDS; word++) begin
            int index;
            index = 4 * quad + word;
            if (!job.double_expected[index] && rng_dcp_word[unit].data[word] !== job.words[index])
            begin
              fail($sformatf(
                   "dcp %0d sector %0d word %0d: got %h expected %h",
                   unit,
                   job.request.sector,
                   index,
                   rng_dcp_word[unit].data[word],
                   job.words[index]
                   ));
            end
            if (rng_dcp_word[unit].ecc_double[word] !== job.double_expected[index]) begin
              fail($sformatf(
                   "dcp %0d word %0d: ecc_double %b expected %b",
                   unit,
                   index,
                   rng_dcp_word[unit].ecc_double[word],
                   job.double_expected[index]
                   ));
            end
          end
          if (quad == quads - 1) begin
            void'(expect_queue[unit].pop_front());
            quad_count[unit] = 0;
            loads_done++;
          end else begin
            quad_count[unit] = quad + 1;
          end
        end
      end
    end
  end

  // Bus helpers
  task automatic idle_inputs();
    fch_rng_index_rd_valid  <= 1'b0;
    fch_rng_index_rd_demand <= 1'b0;
    fch_rng_index_wr_valid  <= 1'b0;
    fch_rng_index_wr_walk   <= 1'b0;
    fch_rng_alloc_valid     <= 1'b0;
    fch_rng_free_valid      <= 1'b0;
    job_start               <= 1'b0;
  endtask

  task automatic start_job(input int luma_sectors, input int luma_window, input int chroma_window,
                           input int trailing, input int chroma_trailing = -1);
    luma_size = luma_sectors;
    job_desc.luma_sectors <= (SECTOR_W + 1)'(luma_sectors);
    job_desc.window_rows[0] <= WINDOW_W'(luma_window);
    job_desc.window_rows[1] <= WINDOW_W'(chroma_window);
    job_desc.trailing_rows[0] <= WINDOW_W'(trailing);
    job_desc.trailing_rows[1] <= WINDOW_W'((chroma_trailing < 0) ? trailing : chroma_trailing);
    window_model = '{0, 0};
    below_run_model = '{0, 0};
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic alloc(input int plane, input int row, input int sectors, output int sector);
    #0.1;
    fch_rng_alloc_valid   = 1'b1;
    fch_rng_alloc_plane   = plane[0];
    fch_rng_alloc_row     = ROW_W'(row);
    fch_rng_alloc_sectors = SECTORS_W'(sectors);
    do @(posedge clk); while (!rng_fch_alloc_ready);
    sector = int'(rng_fch_alloc_sector);
    #0.1;
    fch_rng_alloc_valid = 1'b0;
  endtask

  // True when the region could take the record this cycle
  task automatic alloc_probe(input int plane, input int row, input int sectors, output bit ready);
    #0.1;
    fch_rng_alloc_valid   = 1'b0;
    fch_rng_alloc_plane   = plane[0];
    fch_rng_alloc_row     = ROW_W'(row);
    fch_rng_alloc_sectors = SECTORS_W'(sectors);
    @(posedge clk);
    #0.1 ready = rng_fch_alloc_ready;
  endtask

  task automatic free_rows(input int plane, input int upto, output int cycles);
    #0.1;
    fch_rng_free_valid = 1'b1;
    fch_rng_free_plane = plane[0];
    fch_rng_free_upto = ROW_W'(upto);
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!rng_fch_free_ready);
    #0.1;
    fch_rng_free_valid = 1'b0;
    @(posedge clk);
  endtask

  task automatic index_write(input int plane, input int row, input int col,
                             input index_entry_t entry, input bit walk);
    #0.1;
    fch_rng_index_wr_valid     = 1'b1;
    fch_rng_index_wr_pos.plane = plane[0];
    fch_rng_index_wr_pos.row   = ROW_W'(row);
    fch_rng_index_wr_pos.col   = COL_W'(col);
    fch_rng_index_wr_entry     = entry;
    fch_rng_index_wr_walk      = walk;
    @(posedge clk);
    #0.1;
    fch_rng_index_wr_valid = 1'b0;
    fch_rng_index_wr_walk  = 1'b0;
  endtask

  task automatic index_read(input int plane, input int row, input int col, input bit demand,
                            output index_result_t result);
    #0.1;
    fch_rng_index_rd_valid     = 1'b1;
    fch_rng_index_rd_pos.plane = plane[0];
    fch_rng_index_rd_pos.row   = ROW_W'(row);
    fch_rng_index_rd_pos.col   = COL_W'(col);
    fch_rng_index_rd_demand    = demand;
    @(posedge clk);
    #0.1;
    fch_rng_index_rd_valid  = 1'b0;
    fch_rng_index_rd_demand = 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (!rng_fch_index_rd_valid) fail("index result missing two cycles after the read");
    result = rng_fch_index_rd_result;
  endtask

  function automatic index_entry_t make_entry(input int state, input int sector, input int sectors);
    index_entry_t entry;
    entry = '0;
    entry.state = entry_state_e'(state);
    entry.sector = SECTOR_W'(sector);
    entry.header.sectors = SECTORS_W'(sectors);
    entry.header.mode = MODE_COMPRESSED;
    return entry;
  endfunction

  task automatic expect_entry(input string name, input index_result_t result,
                              input index_entry_t entry, input bit in_window);
    if (result.entry !== entry) begin
      fail($sformatf("%s: entry %h, expected %h", name, result.entry, entry));
    end
    if (result.in_window !== in_window) begin
      fail($sformatf("%s: in_window %b, expected %b", name, result.in_window, in_window));
    end
  endtask

  task automatic wait_fills();
    while (fill_queue.size() != 0 || fch_rng_fill_valid) @(posedge clk);
  endtask

  task automatic wait_loads();
    int pending;
    do begin
      @(posedge clk);
      pending = load_queue.size() + expect_queue[0].size() + expect_queue[1].size();
    end while (pending != 0 || fch_rng_load_valid);
  endtask

  task automatic push_record(input int plane, input int sector, input int sectors);
    for (int i = 0; i < 2 * sectors; i++) begin
      fill_word_t word;
      word.plane  = plane[0];
      word.sector = SECTOR_W'(sector);
      word.index  = WORD_INDEX_W'(i);
      word.data   = {$urandom, $urandom, $urandom, $urandom};
      word.last   = i == 2 * sectors - 1;
      fill_queue.push_back(word);
      fills_pushed++;
    end
    records_pushed++;
  endtask

  task automatic push_load(input int target, input int plane, input int sector, input int sectors);
    load_job_t job;
    job.request.target = target[0];
    job.request.plane = plane[0];
    job.request.sector = SECTOR_W'(sector);
    job.request.sectors = SECTORS_W'(sectors);
    job.issued = 0;
    job.records_needed = records_pushed;
    job.words = '0;
    job.double_expected = '0;
    load_queue.push_back(job);
  endtask

  // Flip one stored bit of a ring word behind the bank's back
  task automatic flip_bit(input int word, input int bit_index);
    int row;
    row = word / 8;
    case (word % 8)
      0: dut.g_bank[0].u_bank.u_ram.memory_q[row][bit_index] ^= 1'b1;
      1: dut.g_bank[1].u_bank.u_ram.memory_q[row][bit_index] ^= 1'b1;
      2: dut.g_bank[2].u_bank.u_ram.memory_q[row][bit_index] ^= 1'b1;
      3: dut.g_bank[3].u_bank.u_ram.memory_q[row][bit_index] ^= 1'b1;
      4: dut.g_bank[4].u_bank.u_ram.memory_q[row][bit_index] ^= 1'b1;
      5: dut.g_bank[5].u_bank.u_ram.memory_q[row][bit_index] ^= 1'b1;
      6: dut.g_bank[6].u_bank.u_ram.memory_q[row][bit_index] ^= 1'b1;
      default: dut.g_bank[7].u_bank.u_ram.memory_q[row][bit_index] ^= 1'b1;
    endcase
  endtask

  // A demand read inside the window moves it down to keep the trailing rows
  // above the read. A run of four demand reads below the window with none
  // inside it moves the window the same way, to the fourth read.
  function automatic index_result_t model_read(input int plane, input int row, input bit demand);
    index_result_t result;
    int first;
    int size;
    int keep;
    bit move;
    first = window_model[plane];
    size = int'(job_desc.window_rows[plane]);
    keep = int'(job_desc.trailing_rows[plane]);
    result = '0;
    result.in_window = (row >= first) && (row < first + size);
    move = 1'b0;
    if (demand && result.in_window) begin
      below_run_model[plane] = 0;
      move = row > first + keep;
    end else if (demand && row >= first + size) begin
      below_run_model[plane]++;
      if (below_run_model[plane] == BELOW_RUN) begin
        below_run_model[plane] = 0;
        move = row > first + keep;
        skips_model++;
      end
    end
    if (move) begin
      window_model[plane] = row - keep;
      result.advance = 1'b1;
      result.retire_upto = ROW_W'(row - keep - 1);
    end
    return result;
  endfunction

  // One index read per cycle, each result checked against the model
  task automatic stream_read(input int plane, input int row, input int col, input bit demand);
    #0.1;
    for (int p = 0; p < 2; p++) begin
      if (int'(rng_fch_window_first[p]) != window_model[p]) begin
        fail($sformatf(
             "plane %0d window first %0d, model %0d", p, rng_fch_window_first[p], window_model[p]));
        window_model[p] = int'(rng_fch_window_first[p]);
      end
    end
    fch_rng_index_rd_valid     = 1'b1;
    fch_rng_index_rd_pos.plane = plane[0];
    fch_rng_index_rd_pos.row   = ROW_W'(row);
    fch_rng_index_rd_pos.col   = COL_W'(col);
    fch_rng_index_rd_demand    = demand;
    stream_expect.push_back(model_read(plane, row, demand));
    @(posedge clk);
  endtask

  task automatic stream_end();
    #0.1;
    fch_rng_index_rd_valid  = 1'b0;
    fch_rng_index_rd_demand = 1'b0;
    repeat (4) @(posedge clk);
    if (stream_expect.size() != 0)
      fail($sformatf("%0d index results missing", stream_expect.size()));
    stream_expect.delete();
  endtask

  always @(posedge clk) begin
    if (rst_n && stream_check && rng_fch_index_rd_valid) begin
      if (stream_expect.size() == 0) begin
        fail("index result with no read");
      end else begin
        index_result_t expected;
        expected = stream_expect.pop_front();
        stream_results++;
        if (rng_fch_index_rd_result.in_window !== expected.in_window
            || rng_fch_index_rd_result.advance !== expected.advance
            || rng_fch_index_rd_result.retire_upto !== expected.retire_upto
            || rng_fch_index_rd_result.entry !== '0) begin
          fail($sformatf(
               "index result in %b adv %b upto %0d, model in %b adv %b upto %0d",
               rng_fch_index_rd_result.in_window,
               rng_fch_index_rd_result.advance,
               rng_fch_index_rd_result.retire_upto,
               expected.in_window,
               expected.advance,
               expected.retire_upto
               ));
        end
      end
    end
  end

  // Codec at one tile row, reading four tiles of every row within the search
  // range of both planes
  task automatic codec_row(input int row, input int frame_rows, input int search,
                           ref int reads_below[2], ref int reads[2]);
    for (int plane = 0; plane < 2; plane++) begin
      int center;
      int range;
      int rows;
      center = plane ? row / 2 : row;
      range  = plane ? search / 2 : search;
      rows   = plane ? frame_rows / 2 : frame_rows;
      for (int r = center - range; r <= center + range; r++) begin
        if (r < 0 || r >= rows) continue;
        for (int col = 0; col < 4; col++) begin
          if (r >= window_model[plane] + int'(job_desc.window_rows[plane])) reads_below[plane]++;
          reads[plane]++;
          stream_read(plane, r, col, 1'b1);
        end
      end
    end
  endtask

  // Directed: a codec that stops reading and resumes below the window
  task automatic test_window_skip();
    int reads_below[2];
    int reads[2];
    int sector;
    int total;
    logic [SECTOR_W:0] free_before;

    $display("test_window_skip");
    start_job(1024, 40, 20, 32, 16);
    stream_check = 1'b1;
    reads_below = '{0, 0};
    reads = '{0, 0};

    // Codec rows 0 to 55 read their reference, rows 56 to 99 are intra
    for (int row = 0; row <= 55; row++) codec_row(row, 272, 16, reads_below, reads);
    stream_end();
    if (rng_fch_window_first[0] != 9'd39 || rng_fch_window_first[1] != 9'd19) begin
      fail($sformatf(
           "windows at %0d/%0d before the intra rows, expected 39/19",
           rng_fch_window_first[0],
           rng_fch_window_first[1]
           ));
    end

    // The prefetcher has walked both windows, each row with one record
    free_rows(0, 38, free_cycles);
    free_rows(1, 18, free_cycles);
    total = 0;
    for (int row = 39; row < 79; row++) begin
      alloc(0, row, 6, sector);
      total += 6;
    end
    for (int row = 19; row < 39; row++) alloc(1, row, 2, sector);

    // Codec rows 100 to 271 resume far below both windows
    reads_below = '{0, 0};
    reads = '{0, 0};
    for (int row = 100; row < 272; row++) codec_row(row, 272, 16, reads_below, reads);
    stream_end();
    $display("  after row 100: luma %0d of %0d reads below the window, chroma %0d of %0d",
             reads_below[0], reads[0], reads_below[1], reads[1]);
    if (reads_below[0] != BELOW_RUN || reads_below[1] != BELOW_RUN) begin
      fail($sformatf(
           "%0d luma and %0d chroma reads below the window, expected %0d each",
           reads_below[0],
           reads_below[1],
           BELOW_RUN
           ));
    end
    if (rng_fch_window_first[0] != 9'd239 || rng_fch_window_first[1] != 9'd119) begin
      fail($sformatf(
           "windows at %0d/%0d at the frame end, expected 239/119",
           rng_fch_window_first[0],
           rng_fch_window_first[1]
           ));
    end

    // Skipped rows retire with the rest, one row per cycle from the tail
    free_before = dut.u_alloc.free_q[0];
    free_rows(0, int'(rng_fch_window_first[0]) - 1, free_cycles);
    if (free_cycles != 239 - 39) fail($sformatf("luma free took %0d cycles", free_cycles));
    if (rng_fch_tail_row[0] != 9'd239) fail($sformatf("luma tail at %0d", rng_fch_tail_row[0]));
    if (dut.u_alloc.free_q[0] != free_before + (SECTOR_W + 1)'(total)) begin
      fail($sformatf(
           "luma free count %0d after the skip, expected %0d",
           dut.u_alloc.free_q[0],
           free_before + (SECTOR_W + 1)'(total)
           ));
    end
    if (dut.u_alloc.free_q[0] != 14'd1024) fail("luma region not empty after the skip");
    free_rows(1, int'(rng_fch_window_first[1]) - 1, free_cycles);
    if (rng_fch_tail_row[1] != 9'd119) fail($sformatf("chroma tail at %0d", rng_fch_tail_row[1]));
    if (dut.u_alloc.free_q[1] != 14'(RING_SECTORS - 1024)) begin
      fail("chroma region not empty after the skip");
    end
    stream_check = 1'b0;
  endtask

  // Sectors of the loads not yet delivered must never be handed out again
  function automatic bit load_overlaps(input int plane, input int sector, input int sectors);
    load_job_t open[$];
    open = load_queue;
    for (int unit = 0; unit < DECOMPRESSORS; unit++) open = {open, expect_queue[unit]};
    foreach (open[i]) begin
      if (int'(open[i].request.plane) != plane) continue;
      for (int a = 0; a < sectors; a++) begin
        for (int b = 0; b < int'(open[i].request.sectors); b++) begin
          if ((sector - region_base(
                  plane
              ) + a) % region_size(
                  plane
              ) == (int'(open[i].request.sector) - region_base(
                  plane
              ) + b) % region_size(
                  plane
              ))
            return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  bit long_free = 1'b0;
  int quads_during_free = 0;

  always @(posedge clk) begin
    if (long_free && fch_rng_free_valid && !rng_fch_free_ready)
      quads_during_free += $countones(rng_dcp_word_valid);
  end

  // Directed: after a skip of 200 luma rows, the skipped rows retire while
  // chroma loads of the new window and luma allocations behind the moving
  // tail go on
  task automatic test_free_under_load();
    int reads_below[2];
    int reads[2];
    int sector;
    int chroma_sectors[$];
    int allocated_during;

    $display("test_free_under_load");
    start_job(1024, 40, 20, 32, 16);
    stream_check = 1'b1;
    reads_below = '{0, 0};
    reads = '{0, 0};
    for (int row = 0; row <= 55; row++) codec_row(row, 272, 16, reads_below, reads);
    stream_end();
    free_rows(0, 38, free_cycles);
    free_rows(1, 18, free_cycles);
    for (int row = 39; row < 79; row++) begin
      alloc(0, row, 6, sector);
      push_record(0, sector, 6);
    end
    for (int row = 100; row < 272; row++) codec_row(row, 272, 16, reads_below, reads);
    stream_end();
    free_rows(1, int'(rng_fch_window_first[1]) - 1, free_cycles);
    for (
        int row = int'(rng_fch_window_first[1]); row < int'(rng_fch_window_first[1]) + 12; row++
    ) begin
      alloc(1, row, 4, sector);
      push_record(1, sector, 4);
      chroma_sectors.push_back(sector);
    end
    wait_fills();

    quads_during_free = 0;
    allocated_during = 0;
    long_free = 1'b1;
    fork
      free_rows(0, int'(rng_fch_window_first[0]) - 1, free_cycles);
      begin
        for (int round = 0; round < 3; round++) begin
          foreach (chroma_sectors[i]) push_load((i + round) % 2, 1, chroma_sectors[i], 4);
        end
      end
      begin
        for (
            int row = int'(rng_fch_window_first[0]); row < int'(rng_fch_window_first[0]) + 8; row++
        ) begin
          while (int'(rng_fch_tail_row[0]) + LUMA_SLOTS <= row) @(posedge clk);
          alloc(0, row, 6, sector);
          if (fch_rng_free_valid) allocated_during++;
          if (load_overlaps(0, sector, 6))
            fail($sformatf("luma sector %0d handed out while a load of it is outstanding", sector));
          push_record(0, sector, 6);
        end
      end
    join
    long_free = 1'b0;
    wait_fills();
    wait_loads();
    $display("  luma free of %0d cycles: %0d quads delivered and %0d allocations made during it",
             free_cycles, quads_during_free, allocated_during);
    if (free_cycles != 239 - 39) fail($sformatf("luma free took %0d cycles", free_cycles));
    if (quads_during_free == 0) fail("no load delivered while the skipped rows retired");
    if (allocated_during == 0) fail("no allocation while the skipped rows retired");
    stream_check = 1'b0;
  endtask

  // Random demand and plain reads around both windows
  task automatic test_window_random(input int reads);
    int rows[2];
    longint results_before;

    $display("test_window_random reads %0d", reads);
    skips_model = 0;
    results_before = stream_results;
    for (int job = 0; job < 4; job++) begin
      int size[2];
      int keep[2];
      size[0] = $urandom_range(8, 64);
      size[1] = $urandom_range(4, 32);
      keep[0] = $urandom_range(0, size[0] - 1);
      keep[1] = $urandom_range(0, size[1] - 1);
      start_job(1024, size[0], size[1], keep[0], keep[1]);
      stream_check = 1'b1;
      rows = '{LUMA_ROWS_MAX, LUMA_ROWS_MAX / 2};
      for (int i = 0; i < reads / 4; i++) begin
        int plane;
        int first;
        int row;
        int pick;
        plane = $urandom_range(1);
        first = window_model[plane];
        pick  = $urandom_range(99);
        if (pick < 45) row = first + $urandom_range(0, size[plane] - 1);
        else if (pick < 85) row = first + size[plane] + $urandom_range(0, size[plane]);
        else row = first - $urandom_range(1, 8);
        if (row < 0 || row >= rows[plane]) row = first;
        stream_read(plane, row, $urandom_range(63), $urandom_range(99) < 90);
      end
      stream_end();
      stream_check = 1'b0;
    end
    $display("  %0d index results checked, %0d skips", stream_results - results_before,
             skips_model);
  endtask

  // Directed: index, forwarding and windows
  task automatic test_index();
    index_result_t result;
    index_entry_t  entry_a;
    index_entry_t  entry_b;

    $display("test_index");
    start_job(64, 8, 4, 1);
    for (int col = 0; col < 5; col++) begin
      index_write(0, 3, col, make_entry(ENTRY_INFLIGHT, 10 + col, 2), 1'b1);
    end
    for (int col = 0; col < 6; col++) begin
      index_read(0, 3, col, 1'b0, result);
      expect_entry($sformatf("walked col %0d", col), result, (col < 5) ? make_entry(
                   ENTRY_INFLIGHT, 10 + col, 2) : '0, 1'b1);
    end
    index_read(0, 67, 2, 1'b0, result);
    expect_entry("other row in the slot", result, '0, 1'b0);
    index_read(1, 3, 2, 1'b0, result);
    expect_entry("other plane", result, '0, 1'b1);

    // Write in the read cycle and in the cycle after
    entry_a = make_entry(ENTRY_INFLIGHT, 100, 3);
    entry_b = make_entry(ENTRY_FAULTED, 200, 4);
    fch_rng_index_rd_valid <= 1'b1;
    fch_rng_index_rd_pos   <= '{plane: 1'b0, row: 9'd3, col: 6'd1};
    fch_rng_index_wr_valid <= 1'b1;
    fch_rng_index_wr_pos   <= '{plane: 1'b0, row: 9'd3, col: 6'd1};
    fch_rng_index_wr_entry <= entry_a;
    fch_rng_index_wr_walk  <= 1'b0;
    @(posedge clk);
    fch_rng_index_rd_pos   <= '{plane: 1'b0, row: 9'd3, col: 6'd2};
    fch_rng_index_wr_pos   <= '{plane: 1'b0, row: 9'd3, col: 6'd2};
    fch_rng_index_wr_entry <= entry_b;
    fch_rng_index_rd_valid <= 1'b1;
    fch_rng_index_wr_valid <= 1'b0;
    @(posedge clk);
    fch_rng_index_rd_valid <= 1'b0;
    fch_rng_index_wr_valid <= 1'b1;
    @(posedge clk);
    fch_rng_index_wr_valid <= 1'b0;
    if (!rng_fch_index_rd_valid) fail("forwarded read result missing");
    expect_entry("write in the read cycle", rng_fch_index_rd_result, entry_a, 1'b1);
    @(posedge clk);
    if (!rng_fch_index_rd_valid) fail("forwarded read result missing");
    expect_entry("write one cycle after the read", rng_fch_index_rd_result, entry_b, 1'b1);

    // Walk write of the column read one cycle before
    fch_rng_index_rd_valid <= 1'b1;
    fch_rng_index_rd_pos   <= '{plane: 1'b0, row: 9'd3, col: 6'd5};
    @(posedge clk);
    fch_rng_index_rd_valid <= 1'b0;
    fch_rng_index_wr_valid <= 1'b1;
    fch_rng_index_wr_pos   <= '{plane: 1'b0, row: 9'd3, col: 6'd5};
    fch_rng_index_wr_entry <= entry_a;
    fch_rng_index_wr_walk  <= 1'b1;
    @(posedge clk);
    fch_rng_index_wr_valid <= 1'b0;
    fch_rng_index_wr_walk  <= 1'b0;
    @(posedge clk);
    expect_entry("walk write after the read", rng_fch_index_rd_result, entry_a, 1'b1);

    // A new row takes the slot at column 0
    index_write(0, 67, 0, entry_b, 1'b1);
    index_read(0, 3, 0, 1'b0, result);
    expect_entry("old row after the slot moved on", result, '0, 1'b1);

    // Window advance
    index_read(0, 5, 0, 1'b1, result);
    if (!result.advance || result.retire_upto != 9'd3) begin
      fail($sformatf("advance %b upto %0d, expected 1 and 3", result.advance, result.retire_upto));
    end
    if (rng_fch_window_first[0] != 9'd4) fail("luma window did not move to row 4");
    index_read(0, 5, 0, 1'b1, result);
    if (result.advance) fail("advance without the first row moving");
    index_read(0, 3, 0, 1'b0, result);
    if (result.in_window) fail("row 3 still in the window");
    index_read(0, 11, 0, 1'b0, result);
    if (!result.in_window) fail("row 11 outside the window 4..11");
    index_read(0, 12, 0, 1'b0, result);
    if (result.in_window) fail("row 12 inside the window 4..11");
    index_read(0, 13, 0, 1'b1, result);
    if (result.advance || rng_fch_window_first[0] != 9'd4) fail("advance from outside the window");
    if (rng_fch_window_first[1] != 9'd0) fail("chroma window moved with luma");

    // Back-to-back demand reads see the moved window at once
    fch_rng_index_rd_valid <= 1'b1;
    fch_rng_index_rd_demand <= 1'b1;
    fch_rng_index_rd_pos <= '{plane: 1'b1, row: 9'd3, col: 6'd0};
    @(posedge clk);
    fch_rng_index_rd_pos <= '{plane: 1'b1, row: 9'd1, col: 6'd0};
    @(posedge clk);
    fch_rng_index_rd_valid  <= 1'b0;
    fch_rng_index_rd_demand <= 1'b0;
    @(posedge clk);
    if (!rng_fch_index_rd_result.advance || rng_fch_index_rd_result.retire_upto != 9'd1) begin
      fail("chroma demand read at row 3 did not retire up to row 1");
    end
    @(posedge clk);
    if (rng_fch_index_rd_result.in_window) fail("row 1 still in the chroma window after the move");

    // Retire luma rows 0 to 3, one per cycle
    free_rows(0, 3, free_cycles);
    if (free_cycles != 4) fail($sformatf("freeing rows 0 to 3 took %0d cycles", free_cycles));
    if (rng_fch_tail_row[0] != 9'd4)
      fail($sformatf("tail row %0d after freeing up to 3", rng_fch_tail_row[0]));
    free_rows(0, 2, free_cycles);
    if (free_cycles != 1) fail($sformatf("an empty free took %0d cycles", free_cycles));
    if (rng_fch_tail_row[0] != 9'd4) fail("tail moved on a free behind it");

    // Job start resets windows, tails and walk progress
    start_job(64, 8, 4, 1);
    if (rng_fch_window_first != '0 || rng_fch_tail_row != '0) fail("job start left windows");
    index_read(0, 67, 0, 1'b0, result);
    expect_entry("entry after job start", result, '0, 1'b0);
  endtask

  // Directed: allocation, wrap, fill, load and ECC
  task automatic test_region(input int plane, input int luma_sectors, input int first_sectors);
    int size;
    int used;
    int head;
    int sector;
    int records[$];
    int row_used[64];
    int count;
    int row;
    bit ready;
    bit wrapped;
    index_result_t result;

    $display("test_region plane %0d luma_sectors %0d", plane, luma_sectors);
    start_job(luma_sectors, 64, 32, 0);
    size = region_size(plane);
    head = region_base(plane);
    used = 0;
    row_used = '{default: 0};

    // Allocate three records per row until the region refuses
    count = 0;
    while (1) begin
      row = count / 3;
      alloc_probe(plane, row, first_sectors, ready);
      if (ready != (used + first_sectors <= size)) begin
        fail($sformatf("alloc ready %b with %0d of %0d used", ready, used, size));
      end
      if (!ready) break;
      alloc(plane, row, first_sectors, sector);
      if (sector != head) fail($sformatf("allocated %0d, expected %0d", sector, head));
      head = region_base(plane) + (head - region_base(plane) + first_sectors) % size;
      used += first_sectors;
      row_used[row] += first_sectors;
      push_record(plane, sector, first_sectors);
      records.push_back(sector);
      count++;
    end
    foreach (records[i]) push_load(i % 2, plane, records[i], first_sectors);
    wait_loads();

    // Isolated load latency
    expect_latency = 3;
    push_load(1, plane, records[0], first_sectors);
    wait_loads();
    expect_latency = 0;

    // Retire rows 0 to 3
    index_read(plane, 4, 0, 1'b1, result);
    if (!result.advance || result.retire_upto != 9'd3)
      fail("demand read at row 4 did not retire 0..3");
    free_rows(plane, 3, free_cycles);
    for (int i = 0; i < 4; i++) used -= row_used[i];
    if (rng_fch_tail_row[plane] != 9'd4) fail("tail row not 4 after the free");

    // Six-sector records until the region refuses, so the head wraps
    wrapped = 1'b0;
    for (int i = 0;; i++) begin
      row = count / 3 + 1 + i / 2;
      alloc_probe(plane, row, 6, ready);
      if (ready != (used + 6 <= size)) begin
        fail($sformatf("alloc ready %b with %0d of %0d used", ready, used, size));
      end
      if (!ready) break;
      alloc(plane, row, 6, sector);
      if (sector != head) fail($sformatf("allocated %0d, expected %0d", sector, head));
      if (sector - region_base(plane) + 6 > size) wrapped = 1'b1;
      head = region_base(plane) + (head - region_base(plane) + 6) % size;
      used += 6;
      push_record(plane, sector, 6);
      push_load(i % 2, plane, sector, 6);
    end
    if (!wrapped) fail("no record straddled the region end");
    wait_loads();

    // Single and double bit errors
    begin
      int word;
      int words_before;
      words_before = corrected_words;
      sector = records[13];
      word = record_word(plane, sector, 1);
      flip_bit(word, 17);
      word = record_word(plane, sector, 4);
      flip_bit(word, 136);
      push_load(0, plane, sector, first_sectors);
      wait_loads();
      repeat (4) @(posedge clk);
      if (corrected_words - words_before != 2) begin
        fail($sformatf("%0d corrected words counted, expected 2", corrected_words - words_before));
      end
      word = record_word(plane, sector, 2);
      flip_bit(word, 3);
      flip_bit(word, 90);
      double_word[word] = 1'b1;
      push_load(1, plane, sector, first_sectors);
      wait_loads();
      double_word[word] = 1'b0;
    end
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    int sector;
    index_result_t result;

    $display("test_reset");
    start_job(1024, 64, 32, 0);
    for (int i = 0; i < 6; i++) begin
      alloc(i % 2, 0, 6, sector);
      push_record(i % 2, sector, 6);
      push_load(i % 2, i % 2, sector, 6);
    end
    repeat (20) @(posedge clk);
    #0.1;
    rst_n = 1'b0;
    fill_queue.delete();
    fills_pushed = fills_done;
    last_accepted.delete();
    records_pushed = records_written;
    load_queue.delete();
    expect_queue[0].delete();
    expect_queue[1].delete();
    quad_count = '{0, 0};
    #0.1;
    fch_rng_fill_valid = 1'b1;
    fch_rng_load_valid = 1'b1;
    fch_rng_free_valid = 1'b1;
    fch_rng_alloc_valid = 1'b1;
    fch_rng_alloc_sectors = 3'd1;
    #0.1;
    if (rng_fch_fill_ready || rng_fch_load_ready || rng_fch_free_ready || rng_fch_alloc_ready) begin
      fail("a port is ready while in reset");
    end
    if (rng_dcp_word_valid != '0 || rng_fch_index_rd_valid) fail("a valid is high in reset");
    fch_rng_fill_valid  = 1'b0;
    fch_rng_load_valid  = 1'b0;
    fch_rng_free_valid  = 1'b0;
    fch_rng_alloc_valid = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;

    // Index read in the first cycle out of reset sees an empty index
    index_read(0, 0, 0, 1'b0, result);
    expect_entry("index after reset", result, '0, 1'b1);
    start_job(1024, 64, 32, 0);
    alloc(0, 0, 5, sector);
    if (sector != 0) fail($sformatf("first allocation after reset at %0d", sector));
    push_record(0, sector, 5);
    push_load(1, 0, sector, 5);
    wait_loads();
  endtask

  // Fills streaming while both decompressors load back to back
  task automatic test_contention();
    int sector;
    int sectors[$];
    longint start;
    longint fill_waits;

    $display("test_contention");
    start_job(4096, 64, 32, 0);
    for (int i = 0; i < 16; i++) begin
      alloc(0, i / 4, 6, sector);
      push_record(0, sector, 6);
      sectors.push_back(sector);
    end
    wait_fills();
    for (int round = 0; round < 4; round++) begin
      foreach (sectors[i]) push_load(i % 2, 0, sectors[i], 6);
    end
    for (int i = 0; i < 16; i++) begin
      alloc(1, i / 4, 6, sector);
      push_record(1, sector, 6);
    end
    start = cycle;
    fill_waits = 0;
    while (fill_queue.size() != 0 || fch_rng_fill_valid) begin
      @(posedge clk);
      if (fch_rng_fill_valid && !rng_fch_fill_ready) fill_waits++;
    end
    $display("  192 fill words in %0d cycles, %0d refused", cycle - start, fill_waits);
    wait_loads();
  endtask

  // Directed: fill queue, written pulses and loads right behind them. The
  // ready must be the queue's room in every cycle, also while loads take the
  // head's bank. Every record gives one written pulse, within four cycles of
  // its last word being accepted, and a load issued on the pulse reads the
  // record whole.
  task automatic test_fill_queue();
    int sector;
    int sectors[$];
    longint ready_on_taken;
    longint refused;
    longint pushed_before;
    longint written_before;

    $display("test_fill_queue");
    start_job(4096, 64, 32, 0);
    pushed_before = records_pushed;
    written_before = records_written;
    written_latency_max = 0;
    for (int i = 0; i < 8; i++) begin
      alloc(0, i / 4, 6, sector);
      push_record(0, sector, 6);
      sectors.push_back(sector);
    end
    wait_fills();
    for (int round = 0; round < 4; round++) begin
      foreach (sectors[i]) push_load(i % 2, 0, sectors[i], 6);
    end

    // Records of one to six sectors, each loaded as soon as it is written
    ready_on_taken = 0;
    refused = 0;
    for (int i = 0; i < 24; i++) begin
      alloc(1, i / 4, 1 + i % 6, sector);
      push_record(1, sector, 1 + i % 6);
      push_load(i % 2, 1, sector, 1 + i % 6);
    end
    while (fill_queue.size() != 0 || fch_rng_fill_valid || load_queue.size() != 0) begin
      @(posedge clk);
      #0.1;
      if (rng_fch_fill_ready != (dut.u_fill_queue.count_q != 2'd2))
        fail("fill ready differs from the fill queue's room");
      if (fch_rng_fill_valid && !rng_fch_fill_ready) refused++;
      if (rng_fch_fill_ready && dut.fill_head_valid && (dut.quad_grant[0]
          && dut.quad_banks[0][dut.fill_head.bank] || dut.quad_grant[1]
          && dut.quad_banks[1][dut.fill_head.bank]))
        ready_on_taken++;
    end
    wait_loads();
    repeat (4) @(posedge clk);
    $display("  fill refused %0d cycles, ready %0d times while a load held the head's bank",
             refused, ready_on_taken);
    $display("  %0d written pulses for %0d records, longest %0d cycles after the last word",
             records_written - written_before, records_pushed - pushed_before, written_latency_max);
    if (ready_on_taken == 0) fail("no cycle with the head's bank taken by a load");
    if (records_written - written_before != records_pushed - pushed_before)
      fail("written pulses do not match the records");
    if (last_accepted.size() != 0) fail("last words accepted without a written pulse");
    if (written_latency_max > 4)
      fail($sformatf("written pulse %0d cycles after the last word", written_latency_max));
  endtask

  // Random traffic on both planes and both decompressors
  task automatic test_random(input int luma_sectors, input int records);
    int next_row[2];
    int tail_row[2];
    int head[2];
    int done;

    $display("test_random luma_sectors %0d records %0d", luma_sectors, records);
    start_job(luma_sectors, 64, 32, 0);
    next_row = '{0, 0};
    tail_row = '{0, 0};
    head = '{region_base(0), region_base(1)};
    fill_gap_percent = 20;
    done = 0;
    while (done < records) begin
      int plane;
      int row;
      int tiles;
      int slots;
      plane = $urandom_range(1);
      slots = plane ? CHROMA_SLOTS : LUMA_SLOTS;
      row   = next_row[plane];
      tiles = $urandom_range(1, 4);

      // Retire everything loaded once the plane runs out of slots or space
      if (row >= tail_row[plane] + slots - 1) begin
        index_result_t result;
        wait_fills();
        wait_loads();
        index_read(plane, row, 0, 1'b1, result);
        free_rows(plane, row - 1, free_cycles);
        tail_row[plane] = row;
      end
      for (int col = 0; col < tiles; col++) begin
        int sectors;
        int sector;
        bit ready;
        sectors = $urandom_range(1, 6);
        alloc_probe(plane, row, sectors, ready);
        if (!ready) begin
          index_result_t result;
          wait_fills();
          wait_loads();
          if (row > tail_row[plane]) begin
            index_read(plane, row, 0, 1'b1, result);
            free_rows(plane, row - 1, free_cycles);
            tail_row[plane] = row;
          end
          alloc_probe(plane, row, sectors, ready);
          if (!ready) break;
        end
        alloc(plane, row, sectors, sector);
        if (sector != head[plane])
          fail($sformatf("allocated %0d, expected %0d", sector, head[plane]));
        head[plane] = region_base(plane) +
            (head[plane] - region_base(plane) + sectors) % region_size(plane);
        push_record(plane, sector, sectors);
        push_load($urandom_range(1), plane, sector, sectors);
        done++;
      end
      next_row[plane] = row + 1;
    end
    wait_fills();
    wait_loads();
    fill_gap_percent = 0;
  endtask

  initial begin
    double_word = '0;
    job_desc = '0;
    fch_rng_index_rd_pos = '0;
    fch_rng_index_wr_pos = '0;
    fch_rng_index_wr_entry = '0;
    fch_rng_alloc_plane = 1'b0;
    fch_rng_alloc_row = '0;
    fch_rng_alloc_sectors = '0;
    fch_rng_free_plane = 1'b0;
    fch_rng_free_upto = '0;
    fch_rng_fill_word = '0;
    fch_rng_load_request = '0;
    idle_inputs();
    quad_count = '{0, 0};
    void'($urandom(32'd7));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_index();
    test_window_skip();
    test_free_under_load();
    test_window_random(8000);
    test_region(0, 64, 3);
    test_region(1, RING_SECTORS - 96, 5);
    test_reset();
    test_contention();
    test_fill_queue();
    test_random(64, 400);
    test_random(RING_SECTORS - 64, 400);
    test_random(1024, 600);
    test_random(4096, 600);

    $display("loads %0d, first quad latency mean %0.2f max %0d cycles", loads_done,
             real'(latency_sum) / real'(latency_count), latency_max);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #2_000_000;
    $display("FAIL: timeout");
    $fatal(1);
  end

endmodule
