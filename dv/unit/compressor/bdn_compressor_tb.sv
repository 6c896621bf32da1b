// Unit testbench of bdn_compressor, checked against model vector files

module bdn_compressor_tb;
  import bdn_pkg::*;

  typedef struct {
    tile_pos_t pos;
    logic depth10;
    logic [TAG_W-1:0] tag;
    logic [SAMPLE_W-1:0] samples[TILE_SAMPLES];
    logic [15:0] header;
    int mode;
    int sectors;
    logic [WORD_W-1:0] words[MAX_WORDS];
  } vector_t;

  typedef struct {
    int index;
    tile_pos_t pos;
    logic [15:0] header;
    int count;
    logic [WORD_W-1:0] words[MAX_WORDS];
  } expect_t;

  logic clk;
  logic rst_n;
  job_desc_t job_desc;
  logic apt_cmp_valid;
  tile_xfer_t apt_cmp_xfer;
  logic cmp_apt_ready;
  logic cmp_wre_valid;
  record_word_t cmp_wre_word;
  logic wre_cmp_ready;
  logic cmp_job_idle;

  bdn_compressor u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_desc     (job_desc),
      .apt_cmp_valid(apt_cmp_valid),
      .apt_cmp_xfer (apt_cmp_xfer),
      .cmp_apt_ready(cmp_apt_ready),
      .cmp_wre_valid(cmp_wre_valid),
      .cmp_wre_word (cmp_wre_word),
      .wre_cmp_ready(wre_cmp_ready),
      .cmp_job_idle (cmp_job_idle)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Settings
  string vector_path;
  int unsigned seed;
  int gap_percent;
  int stall_percent;
  int invalidate_percent;
  int reset_tile;

  vector_t vectors[$];
  expect_t expected[$];
  int errors;
  int records_checked;
  int words_checked;
  int invalidates_sent;
  longint cycle;
  longint first_input_cycle;
  longint last_output_cycle;
  longint steady_start_cycle;
  int steady_start_record;
  int output_word_index;
  bit measuring;

  always @(posedge clk) cycle <= cycle + 1;

  // The input and output sides draw from their own streams, so a change of
  // design timing does not change the stimulus.
  int unsigned input_random_q;
  int unsigned output_random_q;

  function automatic int unsigned xorshift(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int random_percent(ref int unsigned state);
    return int'(xorshift(state) % 100);
  endfunction

  // Vector file
  task automatic read_vectors(input string path);
    int file;
    string line;
    int plane, row, col, depth10, tag, mode, sectors, header;
    vector_t v;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open vector file %s", path);
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() == 0) continue;
      case (line[0])
        "T": begin
          if ($sscanf(line, "T %d %d %d %d %h", plane, row, col, depth10, tag) != 5)
            $fatal(1, "bad T line: %s", line);
          v.pos.plane = plane[0];
          v.pos.row = ROW_W'(row);
          v.pos.col = COL_W'(col);
          v.depth10 = depth10[0];
          v.tag = TAG_W'(tag);
          v.sectors = 0;
        end
        "S": begin
          if (line.len() < 2 + 4 * TILE_SAMPLES - 1) $fatal(1, "short S line");
          for (int i = 0; i < TILE_SAMPLES; i++) begin
            v.samples[i] = SAMPLE_W'(line.substr(2 + 4 * i, 4 + 4 * i).atohex());
          end
        end
        "H": begin
          if ($sscanf(line, "H %h %d %d", header, mode, sectors) != 3)
            $fatal(1, "bad H line: %s", line);
          v.header = 16'(header);
          v.mode = mode;
          v.sectors = 0;
          // Words follow, two per sector
          for (int w = 0; w < 2 * sectors; w++) begin
            logic [WORD_W-1:0] word;
            if ($fgets(line, file) == 0 || $sscanf(line, "W %h", word) != 1)
              $fatal(1, "missing W line");
            v.words[w] = word;
          end
          v.sectors = sectors;
          vectors.push_back(v);
        end
        "E": break;
        default: $fatal(1, "unexpected line: %s", line);
      endcase
    end
    $fclose(file);
  endtask

  // Output side
  task automatic check_word(input record_word_t word);
    expect_t e;
    if (expected.size() == 0) begin
      $display("ERROR cycle %0d: unexpected output word %h", cycle, word.data);
      errors++;
      return;
    end
    e = expected[0];
    if (word.data !== e.words[output_word_index] || word.header !== e.header
        || word.pos !== e.pos || word.last !== (output_word_index == e.count - 1)) begin
      if (errors < 20) begin
        $display("ERROR record %0d (vector %0d) word %0d: data %h header %h pos %h last %b",
                 records_checked, e.index, output_word_index, word.data, word.header, word.pos,
                 word.last);
        $display("      expected                   data %h header %h pos %h last %b",
                 e.words[output_word_index], e.header, e.pos, output_word_index == e.count - 1);
      end
      errors++;
    end
    words_checked++;
    if (output_word_index == e.count - 1 || word.last) begin
      void'(expected.pop_front());
      output_word_index = 0;
      records_checked++;
      last_output_cycle = cycle;
      if (records_checked == steady_start_record) steady_start_cycle = cycle;
    end else begin
      output_word_index++;
    end
  endtask

  // Nothing is checked before the first reset, because every flop may start
  // at a random value
  bit reset_done = 1'b0;

  always @(negedge clk) begin
    if (!rst_n || !reset_done) begin
      wre_cmp_ready <= 1'b0;
    end else begin
      wre_cmp_ready = (random_percent(output_random_q) >= stall_percent);
      if (cmp_wre_valid && wre_cmp_ready) check_word(cmp_wre_word);
    end
  end

  // Input side
  task automatic idle_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_xfer(input tile_xfer_t xfer);
    if (first_input_cycle < 0) first_input_cycle = cycle;
    while (random_percent(input_random_q) < gap_percent) @(negedge clk);
    apt_cmp_valid = 1'b1;
    apt_cmp_xfer  = xfer;
    while (!cmp_apt_ready) @(negedge clk);
    @(negedge clk);
    apt_cmp_valid = 1'b0;
    apt_cmp_xfer  = 'x;
  endtask

  task automatic send_invalidate(input tile_pos_t pos, input logic [TAG_W-1:0] tag);
    tile_xfer_t xfer;
    expect_t e;
    xfer = '0;
    xfer.pos = pos;
    xfer.invalidate = 1'b1;
    xfer.last = 1'b1;
    for (int i = 0; i < BEAT_SAMPLES; i++) xfer.samples[i] = SAMPLE_W'(xorshift(input_random_q));
    e.index = -1;
    e.pos = pos;
    e.header = {^tag, 2'b00, tag, 3'd0, 2'd0};
    e.count = 1;
    e.words[0] = '0;
    expected.push_back(e);
    send_xfer(xfer);
    invalidates_sent++;
  endtask

  task automatic send_tile(input int index);
    tile_xfer_t xfer;
    expect_t e;
    vector_t v;
    v = vectors[index];
    e.index = index;
    e.pos = v.pos;
    e.header = v.header;
    e.count = 2 * v.sectors;
    e.words = v.words;
    expected.push_back(e);
    for (int t = 0; t < TILE_XFERS; t++) begin
      xfer.pos = v.pos;
      xfer.invalidate = 1'b0;
      xfer.last = (t == TILE_XFERS - 1);
      for (int i = 0; i < BEAT_SAMPLES; i++) begin
        xfer.samples[i] = v.samples[(t/2)*TILE_COLS+(t%2)*BEAT_SAMPLES+i];
      end
      send_xfer(xfer);
    end
  endtask

  // Reset in the middle of a tile, with an access in the first cycle after it
  task automatic reset_mid_tile(input int index);
    tile_xfer_t xfer;
    vector_t v;
    v = vectors[index];
    for (int t = 0; t < 3; t++) begin
      xfer.pos = v.pos;
      xfer.invalidate = 1'b0;
      xfer.last = 1'b0;
      for (int i = 0; i < BEAT_SAMPLES; i++)
      xfer.samples[i] = v.samples[(t/2)*TILE_COLS+(t%2)*BEAT_SAMPLES+i];
      send_xfer(xfer);
    end
    rst_n = 1'b0;
    apt_cmp_valid = 1'b0;
    idle_cycles(3);
    expected.delete();
    output_word_index = 0;
    $display("reset at cycle %0d after vector %0d", cycle, index);
    rst_n = 1'b1;
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((expected.size() != 0 || !cmp_job_idle) && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 100000) begin
      $display("ERROR: no progress, %0d records outstanding, idle %b", expected.size(),
               cmp_job_idle);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "+vectors=<file> is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 30;
    if (!$value$plusargs("invalidate=%d", invalidate_percent)) invalidate_percent = 5;
    if (!$value$plusargs("reset_tile=%d", reset_tile)) reset_tile = -1;
    measuring = (gap_percent == 0 && stall_percent == 0 && invalidate_percent == 0 && reset_tile < 0);
    input_random_q = 32'h9e3779b9 ^ seed;
    output_random_q = 32'h85ebca6b ^ (seed * 7);
    read_vectors(vector_path);
    if (vectors.size() == 0) $fatal(1, "no vectors in %s", vector_path);

    errors = 0;
    records_checked = 0;
    words_checked = 0;
    invalidates_sent = 0;
    cycle = 0;
    first_input_cycle = -1;
    steady_start_record = 9;
    steady_start_cycle = -1;
    output_word_index = 0;
    apt_cmp_valid = 1'b0;
    apt_cmp_xfer = '0;
    job_desc = '0;
    job_desc.depth10 = vectors[0].depth10;
    job_desc.target_tag = vectors[0].tag;
    // Give the asynchronous reset a falling edge before the first clock
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    idle_cycles(4);
    rst_n = 1'b1;
    reset_done = 1'b1;

    for (int i = 0; i < vectors.size(); i++) begin
      if (vectors[i].depth10 != job_desc.depth10 || vectors[i].tag != job_desc.target_tag) begin
        wait_drained();
        job_desc.depth10 = vectors[i].depth10;
        job_desc.target_tag = vectors[i].tag;
      end
      if (i == reset_tile) reset_mid_tile(i);
      if (random_percent(input_random_q) < invalidate_percent) begin
        tile_pos_t pos;
        pos = tile_pos_t'(xorshift(input_random_q));
        send_invalidate(pos, job_desc.target_tag);
      end
      send_tile(i);
    end
    wait_drained();
    idle_cycles(10);
    if (expected.size() != 0 || !cmp_job_idle) begin
      $display("ERROR: %0d records missing at the end", expected.size());
      errors++;
    end

    $display("vectors %0d, invalidations %0d, records checked %0d, words %0d, seed %0d",
             vectors.size(), invalidates_sent, records_checked, words_checked, seed);
    if (measuring) begin
      real overall;
      real steady;
      overall = real'(TILE_SAMPLES * vectors.size()) / real'(last_output_cycle - first_input_cycle);
      steady = real'(TILE_SAMPLES * (records_checked - steady_start_record))
             / real'(last_output_cycle - steady_start_cycle);
      $display("throughput: %.3f samples per clock overall, %.3f steady state", overall, steady);
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  // Watchdog
  initial begin
    wait (vectors.size() != 0);
    wait (cycle > 100000 + 1000 * longint'(vectors.size()));
    $fatal(1, "FAIL: timeout at cycle %0d", cycle);
  end

endmodule
