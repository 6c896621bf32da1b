// Unit testbench of bdn_decompressor, driven from model vector files

module tb_decompressor;
  import bdn_pkg::*;

  // Expected outcome kinds
  localparam int EXACT = 0;
  localparam int CONCEALED = 1;
  localparam int DECODED_THEN_CONCEALED = 2;

  typedef struct {
    int                plane;
    int                row;
    int                col;
    bit                depth10;
    logic [TAG_W-1:0]  tag;
    int                samples[TILE_SAMPLES];
    logic [15:0]       header;
    int                mode;
    int                sectors;
    logic [WORD_W-1:0] words[$];
    load_source_e      source;
    bit                shared;
    bit                slverr;
    int                ecc_word;
    fault_cause_e      cause;
    int                outcome;
    int                verify_sectors;
  } tile_case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  job_desc_t       job_desc;
  logic            fch_dcp_valid;
  dispatch_t       fch_dcp_dispatch;
  logic            dcp_fch_ready;
  logic            rng_dcp_word_valid;
  load_word_t      rng_dcp_word;
  logic            fch_dcp_word_valid;
  load_word_t      fch_dcp_word;
  logic            dcp_fch_load_done;
  logic            dcp_fch_mark_valid;
  tile_pos_t       dcp_fch_mark_pos;
  fault_cause_e    dcp_fch_mark_cause;
  logic            dcp_fch_verify_valid;
  verify_request_t dcp_fch_verify;
  logic            fch_dcp_verify_ready;
  logic            dcp_job_fault_valid;
  fault_record_t   dcp_job_fault;
  logic            job_dcp_fault_ready;
  logic            dcp_apt_valid;
  read_beat_t      dcp_apt_beat;
  logic            apt_dcp_ready;
  logic            dcp_job_idle;

  bdn_decompressor dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .fch_dcp_valid       (fch_dcp_valid),
      .fch_dcp_dispatch    (fch_dcp_dispatch),
      .dcp_fch_ready       (dcp_fch_ready),
      .rng_dcp_word_valid  (rng_dcp_word_valid),
      .rng_dcp_word        (rng_dcp_word),
      .fch_dcp_word_valid  (fch_dcp_word_valid),
      .fch_dcp_word        (fch_dcp_word),
      .dcp_fch_load_done   (dcp_fch_load_done),
      .dcp_fch_mark_valid  (dcp_fch_mark_valid),
      .dcp_fch_mark_pos    (dcp_fch_mark_pos),
      .dcp_fch_mark_cause  (dcp_fch_mark_cause),
      .dcp_fch_verify_valid(dcp_fch_verify_valid),
      .dcp_fch_verify      (dcp_fch_verify),
      .fch_dcp_verify_ready(fch_dcp_verify_ready),
      .dcp_job_fault_valid (dcp_job_fault_valid),
      .dcp_job_fault       (dcp_job_fault),
      .job_dcp_fault_ready (job_dcp_fault_ready),
      .dcp_apt_valid       (dcp_apt_valid),
      .dcp_apt_beat        (dcp_apt_beat),
      .apt_dcp_ready       (apt_dcp_ready),
      .dcp_job_idle        (dcp_job_idle)
  );

  // Settings
  string vector_path;
  string run_mode;
  int    seed;
  int    ready_percent;
  int    fault_ready_percent;
  int    gap_percent;
  int    timeout_cycles;

  tile_case_t cases[$];
  tile_case_t expected[$];
  tile_case_t faults_expected[$];
  tile_case_t marks_expected[$];
  tile_case_t verifies_expected[$];
  int verifies_checked = 0;

  int errors = 0;
  int beats_checked = 0;
  int tiles_checked = 0;
  longint cycle = 0;
  longint dispatch_cycle[$];
  longint first_dispatch_cycle = -1;
  longint last_beat_cycle = 0;
  longint latency_sum = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int latency_count = 0;
  int load_done_count = 0;
  int reset_percent = 0;
  int resets_done = 0;
  bit just_reset = 1'b0;
  int tiles_dropped = 0;
  int beat_index = 0;
  bit in_conceal = 1'b0;
  bit first_seen = 1'b0;
  int loads_expected = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Vector file reader; optional D and X lines extend the model format
  task automatic read_vectors(input string path);
    int fd;
    string tag;
    int count;
    tile_case_t c;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $finish(1);
    end
    forever begin
      count = $fscanf(fd, "%s", tag);
      if (count != 1) begin
        $display("ERROR: %s ends without E", path);
        $finish(1);
      end
      if (tag == "E") break;
      if (tag == "T") begin
        tile_case_t blank;
        c = blank;
        c.words = {};
        c.source = SOURCE_RING;
        c.ecc_word = -1;
        c.cause = CAUSE_NONE;
        c.outcome = EXACT;
        void'($fscanf(fd, "%d %d %d %d %h", c.plane, c.row, c.col, c.depth10, c.tag));
      end else if (tag == "S") begin
        for (int i = 0; i < TILE_SAMPLES; i++) void'($fscanf(fd, "%h", c.samples[i]));
      end else if (tag == "D") begin
        int source;
        int shared;
        int slverr;
        void'($fscanf(fd, "%d %d %d %d", source, shared, slverr, c.ecc_word));
        c.source = load_source_e'(source);
        c.shared = shared[0];
        c.slverr = slverr[0];
      end else if (tag == "X") begin
        int cause;
        void'($fscanf(fd, "%d %d %d", cause, c.outcome, c.verify_sectors));
        c.cause = fault_cause_e'(cause);
      end else if (tag == "H") begin
        void'($fscanf(fd, "%h %d %d", c.header, c.mode, c.sectors));
        for (int w = 0; w < 2 * c.sectors; w++) begin
          logic [WORD_W-1:0] word;
          void'($fscanf(fd, "%s %h", tag, word));
          if (tag != "W") begin
            $display("ERROR: expected W line in %s", path);
            $finish(1);
          end
          c.words.push_back(word);
        end
        cases.push_back(c);
      end else begin
        $display("ERROR: unknown line %s in %s", tag, path);
        $finish(1);
      end
    end
    $fclose(fd);
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [SAMPLE_W-1:0] conceal_sample(input tile_case_t c, input int column);
    logic [SAMPLE_W-1:0] mask;
    mask = c.depth10 ? 10'h3ff : 10'h0ff;
    if (c.plane == 0) return job_desc.conceal_value[0] & mask;
    return job_desc.conceal_value[1+(column%2)] & mask;
  endfunction

  // Expected beat from samples or concealment
  function automatic read_beat_t expected_beat(input tile_case_t c, input int beat,
                                               input bit conceal);
    read_beat_t b;
    int per_beat;
    int row;
    int first;
    per_beat = c.depth10 ? 8 : 16;
    row = beat * per_beat / TILE_COLS;
    first = (beat * per_beat) % TILE_COLS;
    b = '0;
    b.last = (beat == TILE_SAMPLES / per_beat - 1);
    b.slverr = c.slverr || (conceal && job_desc.conceal_slverr);
    for (int i = 0; i < per_beat; i++) begin
      b.samples[i] = conceal ? conceal_sample(c, first + i) :
          SAMPLE_W'(c.samples[row*TILE_COLS+first+i]);
    end
    return b;
  endfunction

  // Driver
  // Reset in mid-traffic: every tile in flight is dropped, and the caller
  // dispatches again in the first cycle after reset
  task automatic pulse_reset();
    rst_n = 1'b0;
    fch_dcp_valid = 1'b0;
    rng_dcp_word_valid = 1'b0;
    fch_dcp_word_valid = 1'b0;
    tiles_dropped += expected.size();
    expected.delete();
    dispatch_cycle.delete();
    faults_expected.delete();
    marks_expected.delete();
    verifies_expected.delete();
    beat_index = 0;
    in_conceal = 1'b0;
    first_seen = 1'b0;
    loads_expected = 0;
    load_done_count = 0;
    resets_done++;
    just_reset = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic send_record(input tile_case_t c, input int reset_after);
    int quads;
    // A header of more sectors than a raw record still fills only the slot
    quads = (2 * c.sectors + QUAD_WORDS - 1) / QUAD_WORDS;
    if (quads > QUADS) quads = QUADS;
    for (int q = 0; q < quads; q++) begin
      load_word_t word;
      if (q == reset_after) begin
        pulse_reset();
        return;
      end
      while (gap_percent > 0 && chance(gap_percent)) @(negedge clk);
      word = '0;
      word.last = (q == quads - 1);
      word.index = 2'(q);
      for (int j = 0; j < QUAD_WORDS; j++) begin
        if (QUAD_WORDS * q + j < c.words.size()) word.data[j] = c.words[QUAD_WORDS*q+j];
        if (QUAD_WORDS * q + j == c.ecc_word) word.ecc_double[j] = 1'b1;
      end
      if (c.source == SOURCE_RING) begin
        rng_dcp_word_valid = 1'b1;
        rng_dcp_word = word;
      end else begin
        fch_dcp_word_valid = 1'b1;
        fch_dcp_word = word;
      end
      @(negedge clk);
      rng_dcp_word_valid = 1'b0;
      fch_dcp_word_valid = 1'b0;
      rng_dcp_word = '0;
      fch_dcp_word = '0;
    end
  endtask

  task automatic drive_all();
    foreach (cases[i]) begin
      tile_case_t c;
      c = cases[i];

      // A shared dispatch needs its first dispatch, which a reset dropped
      if (c.shared && just_reset) begin
        tiles_dropped++;
        continue;
      end
      if (c.depth10 != job_desc.depth10) begin
        while (!dcp_job_idle || expected.size() != 0) @(negedge clk);
        job_desc.depth10 = c.depth10;
      end
      if (run_mode == "latency") begin
        while (!dcp_job_idle || expected.size() != 0) @(negedge clk);
        repeat (4) @(negedge clk);
      end else begin
        while (!just_reset && gap_percent > 0 && chance(gap_percent)) @(negedge clk);
        just_reset = 1'b0;
      end
      fch_dcp_valid = 1'b1;
      fch_dcp_dispatch = '0;
      fch_dcp_dispatch.pos = '{plane: c.plane[0], row: ROW_W'(c.row), col: COL_W'(c.col)};
      fch_dcp_dispatch.header = tile_header_t'(c.header);
      fch_dcp_dispatch.source = c.source;
      fch_dcp_dispatch.cause = (c.source == SOURCE_CONCEAL) ? CAUSE_HEADER : CAUSE_NONE;
      fch_dcp_dispatch.slverr = c.slverr;
      fch_dcp_dispatch.shared = c.shared;
      job_desc.reference_tag = c.tag;
      forever begin
        bit taken;
        taken = dcp_fch_ready;
        @(negedge clk);
        if (taken) break;
      end
      expected.push_back(c);
      dispatch_cycle.push_back(cycle);
      if (first_dispatch_cycle < 0) first_dispatch_cycle = cycle;
      if (c.cause != CAUSE_NONE) begin
        if (c.verify_sectors != 0) verifies_expected.push_back(c);
        else faults_expected.push_back(c);
        if (c.source == SOURCE_RING) marks_expected.push_back(c);
      end
      fch_dcp_valid = 1'b0;
      if (c.source != SOURCE_CONCEAL && !c.shared) begin
        loads_expected++;
        send_record(c, chance(reset_percent) ? int'($urandom % 3) : -1);
      end else if (chance(reset_percent)) begin
        pulse_reset();
      end
    end
  endtask

  // Output checker

  always @(posedge clk) begin
    if (rst_n && dcp_apt_valid && !first_seen) begin
      if (dispatch_cycle.size() == 0) begin
        $display("ERROR: beat with no dispatch outstanding");
        errors++;
      end else begin
        int latency;
        latency = int'(cycle + 1 - dispatch_cycle[0]);
        latency_sum += latency;
        latency_count++;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
      end
      first_seen = 1'b1;
    end
    if (rst_n && dcp_apt_valid && apt_dcp_ready) begin
      if (expected.size() == 0) begin
        $display("ERROR: unexpected beat %p", dcp_apt_beat);
        errors++;
      end else begin
        tile_case_t c;
        read_beat_t exact;
        read_beat_t hidden;
        c = expected[0];
        exact = expected_beat(c, beat_index, 1'b0);
        hidden = expected_beat(c, beat_index, 1'b1);
        case (c.outcome)
          EXACT: begin
            if (dcp_apt_beat !== exact) begin
              $display("ERROR: tile %0d (%0d,%0d,%0d) beat %0d got %h expected %h", tiles_checked,
                       c.plane, c.row, c.col, beat_index, dcp_apt_beat, exact);
              errors++;
            end
          end
          CONCEALED: begin
            if (dcp_apt_beat !== hidden) begin
              $display("ERROR: tile %0d (%0d,%0d,%0d) beat %0d got %h expected concealment %h",
                       tiles_checked, c.plane, c.row, c.col, beat_index, dcp_apt_beat, hidden);
              errors++;
            end
          end
          default: begin
            if (!in_conceal && dcp_apt_beat === exact) begin
            end else if (dcp_apt_beat === hidden) begin
              in_conceal = 1'b1;
            end else begin
              $display(
                  "ERROR: tile %0d (%0d,%0d,%0d) beat %0d got %h, neither decoded %h nor concealment %h",
                  tiles_checked, c.plane, c.row, c.col, beat_index, dcp_apt_beat, exact, hidden);
              errors++;
            end
          end
        endcase
        beats_checked++;
        if (dcp_apt_beat.last) begin
          if (c.outcome == DECODED_THEN_CONCEALED && !in_conceal) begin
            $display("ERROR: tile %0d ended without concealment", tiles_checked);
            errors++;
          end
          void'(expected.pop_front());
          void'(dispatch_cycle.pop_front());
          tiles_checked++;
          beat_index = 0;
          in_conceal = 1'b0;
          first_seen = 1'b0;
          last_beat_cycle = cycle;
        end else begin
          beat_index++;
        end
      end
    end
  end

  // Fault records and marks; a late length fault can overtake an earlier tile
  function automatic int find_fault(ref tile_case_t pending[$], input tile_pos_t pos,
                                    input fault_cause_e cause);
    foreach (pending[i]) begin
      if (pos == {pending[i].plane[0], ROW_W'(pending[i].row), COL_W'(pending[i].col)} &&
          cause == pending[i].cause) begin
        return i;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dcp_job_fault_valid && job_dcp_fault_ready) begin
      int i;
      i = find_fault(faults_expected, dcp_job_fault.pos, dcp_job_fault.cause);
      if (i < 0 || dcp_job_fault.recovered || dcp_job_fault.tag != faults_expected[i].tag) begin
        $display("ERROR: unexpected fault record %p", dcp_job_fault);
        errors++;
      end else begin
        faults_expected.delete(i);
      end
    end
    if (rst_n && dcp_fch_mark_valid) begin
      int i;
      i = find_fault(marks_expected, dcp_fch_mark_pos, dcp_fch_mark_cause);
      if (i < 0) begin
        $display("ERROR: unexpected mark %h %s", dcp_fch_mark_pos, dcp_fch_mark_cause.name());
        errors++;
      end else begin
        marks_expected.delete(i);
      end
    end
    if (rst_n && dcp_fch_verify_valid && fch_dcp_verify_ready) begin
      int i;
      i = -1;
      foreach (verifies_expected[j]) begin
        if (i < 0 && int'(dcp_fch_verify.sectors) == verifies_expected[j].verify_sectors &&
            dcp_fch_verify.pos == {verifies_expected[j].plane[0], ROW_W'(verifies_expected[j].row),
                                   COL_W'(verifies_expected[j].col)}) begin
          i = j;
        end
      end
      if (i < 0) begin
        $display("ERROR: unexpected verify request %h, %0d sectors", dcp_fch_verify.pos,
                 dcp_fch_verify.sectors);
        errors++;
      end else begin
        verifies_expected.delete(i);
        verifies_checked++;
      end
    end
    if (rst_n && dcp_fch_load_done) load_done_count++;
  end

  // Backpressure
  always @(negedge clk) begin
    apt_dcp_ready <= (run_mode != "random") || chance(ready_percent);
    job_dcp_fault_ready <= (run_mode != "random") || chance(fault_ready_percent);
    fch_dcp_verify_ready <= (run_mode != "random") || chance(fault_ready_percent);
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $display("ERROR: no +vectors=");
      $finish(1);
    end
    if (!$value$plusargs("mode=%s", run_mode)) run_mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("fault_ready=%d", fault_ready_percent)) fault_ready_percent = 30;
    if (!$value$plusargs("resets=%d", reset_percent)) reset_percent = 0;
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = (run_mode == "random") ? 20 : 0;
    void'($urandom(seed));
    read_vectors(vector_path);
    timeout_cycles = 200 * cases.size() + 1000;

    job_desc = '0;
    job_desc.conceal_value[0] = 10'h155;
    job_desc.conceal_value[1] = 10'h0aa;
    job_desc.conceal_value[2] = 10'h2c3;
    job_desc.conceal_slverr = (seed % 2 == 0);
    job_desc.depth10 = cases.size() > 0 ? cases[0].depth10 : 1'b0;
    fch_dcp_valid = 1'b0;
    fch_dcp_dispatch = '0;
    rng_dcp_word_valid = 1'b0;
    rng_dcp_word = '0;
    fch_dcp_word_valid = 1'b0;
    fch_dcp_word = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fork
      begin
        drive_all();
        while (expected.size() != 0 || faults_expected.size() != 0 || verifies_expected.size() != 0)
        @(posedge clk);
        repeat (20) @(posedge clk);
      end
      begin
        repeat (timeout_cycles) @(posedge clk);
        $display("ERROR: timeout after %0d cycles, %0d tiles left", timeout_cycles,
                 expected.size());
        errors++;
      end
    join_any
    disable fork;

    if (!dcp_job_idle) begin
      $display("ERROR: not idle at the end");
      errors++;
    end
    if (faults_expected.size() != 0 || marks_expected.size() != 0 || verifies_expected.size() != 0)
        begin
      $display("ERROR: %0d fault records, %0d marks and %0d verify requests missing",
               faults_expected.size(), marks_expected.size(), verifies_expected.size());
      errors++;
    end
    if (load_done_count != loads_expected) begin
      $display("ERROR: %0d load done pulses for %0d loads", load_done_count, loads_expected);
      errors++;
    end
    if (tiles_checked + tiles_dropped != cases.size()) begin
      $display("ERROR: %0d of %0d tiles returned, %0d dropped by reset", tiles_checked,
               cases.size(), tiles_dropped);
      errors++;
    end

    $display(
        "%s: %0d tiles, %0d beats checked, %0d verify requests, %0d resets dropping %0d tiles",
        vector_path, tiles_checked, beats_checked, verifies_checked, resets_done, tiles_dropped);
    if (run_mode == "throughput" && tiles_checked > 0) begin
      $display(
          "throughput: %0.2f samples per clock over %0d tiles",
          real'(tiles_checked * TILE_SAMPLES) / real'(last_beat_cycle + 1 - first_dispatch_cycle),
          tiles_checked);
    end
    if (latency_count > 0) begin
      $display("first-beat latency (%s): min %0d, mean %0.1f, max %0d cycles", run_mode,
               latency_min, real'(latency_sum) / real'(latency_count), latency_max);
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
