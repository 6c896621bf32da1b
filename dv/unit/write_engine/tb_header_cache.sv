// Header manager read side against cycle vectors from gen_header_cache.py

`timescale 1ns / 1ps

module tb_header_cache;
  import bdn_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  job_desc_t job_desc;
  logic job_start;
  logic fch_hdr_beat_valid;
  header_beat_t fch_hdr_beat;
  logic fch_hdr_lookup_valid;
  tile_pos_t fch_hdr_lookup_pos;
  logic hdr_fch_lookup_valid;
  header_lookup_t hdr_fch_lookup;
  logic hdr_job_fault_valid;
  fault_record_t hdr_job_fault;
  logic job_hdr_fault_ready = 1'b0;
  logic hdr_job_idle;
  logic hdr_wre_ready;
  logic hdr_wre_valid;
  header_line_t hdr_wre_line;

  always #1.25 clk = !clk;

  bdn_header_mgr u_header_mgr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .job_drain           (1'b0),
      .job_abort           (1'b0),
      .wre_hdr_valid       (1'b0),
      .wre_hdr_ack         ('0),
      .hdr_wre_ready       (hdr_wre_ready),
      .hdr_wre_valid       (hdr_wre_valid),
      .hdr_wre_line        (hdr_wre_line),
      .wre_hdr_ready       (1'b1),
      .wre_hdr_done_valid  (1'b0),
      .wre_hdr_done_ok     (1'b0),
      .fch_hdr_beat_valid  (fch_hdr_beat_valid),
      .fch_hdr_beat        (fch_hdr_beat),
      .fch_hdr_lookup_valid(fch_hdr_lookup_valid),
      .fch_hdr_lookup_pos  (fch_hdr_lookup_pos),
      .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
      .hdr_fch_lookup      (hdr_fch_lookup),
      .hdr_job_fault_valid (hdr_job_fault_valid),
      .hdr_job_fault       (hdr_job_fault),
      .job_hdr_fault_ready (job_hdr_fault_ready),
      .hdr_job_idle        (hdr_job_idle)
  );

  typedef struct {
    tile_pos_t pos;
    int status;
    int cause;
    logic [15:0] header;
  } expected_t;

  int errors = 0;
  int stall_percent = 20;
  int hold_cycles = 0;
  int cycle_count = 0;
  int first_beat_cycle = -1;
  int first_fault_cycle = -1;
  int lookups = 0;
  expected_t expected[$];
  int expected_faults[string];
  int seen_faults[string];

  function automatic string fault_key(int plane, int row, int col, int cause);
    return $sformatf("%0d/%0d/%0d cause %0d", plane, row, col, cause);
  endfunction

  // Lookup answers two cycles after the request
  always @(posedge clk) begin
    if (rst_n && hdr_fch_lookup_valid) begin
      expected_t answer;
      if (expected.size() == 0) begin
        $display("ERROR: lookup answer with no request");
        errors++;
      end else begin
        answer = expected.pop_front();
        lookups++;
        if (int'(hdr_fch_lookup.status) != answer.status ||
            (answer.status != int'(LOOKUP_ABSENT) &&
             (int'(hdr_fch_lookup.cause) != answer.cause ||
              hdr_fch_lookup.header != answer.header))) begin
          $display(
              "ERROR: lookup %0d/%0d/%0d gave status %0d cause %0d header %h, expected %0d %0d %h",
              answer.pos.plane, answer.pos.row, answer.pos.col, hdr_fch_lookup.status,
              hdr_fch_lookup.cause, hdr_fch_lookup.header, answer.status, answer.cause,
              answer.header);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && hdr_job_fault_valid && job_hdr_fault_ready) begin
      seen_faults[fault_key(
          hdr_job_fault.pos.plane,
          hdr_job_fault.pos.row,
          hdr_job_fault.pos.col,
          int'(hdr_job_fault.cause)
      )]++;
      if (hdr_job_fault.tag != job_desc.reference_tag || hdr_job_fault.recovered) begin
        $display("ERROR: fault tag %h recovered %0d", hdr_job_fault.tag, hdr_job_fault.recovered);
        errors++;
      end
    end
    if (rst_n && fch_hdr_beat_valid && first_beat_cycle < 0) first_beat_cycle = cycle_count;
    if (rst_n && hdr_job_fault_valid && first_fault_cycle < 0) first_fault_cycle = cycle_count;
    // Fault port held off for the first cycles, then throttled at random
    cycle_count <= cycle_count + 1;
    job_hdr_fault_ready <= (cycle_count >= hold_cycles) && ($urandom_range(0, 99) >= stall_percent);
    if (rst_n && hdr_wre_valid) begin
      $display("ERROR: header line with no acknowledged tile");
      errors++;
    end
  end

  initial begin
    string vectors;
    string faults;
    int file;
    int width;
    int height;
    int tag;
    int depth10;
    int beat_valid;
    int plane;
    int row;
    int index;
    int miss;
    int error;
    int cause;
    logic [127:0] data;
    int lookup_valid;
    int lookup_plane;
    int lookup_row;
    int lookup_col;
    int status;
    int lookup_cause;
    logic [15:0] header;
    int seed;
    int wait_cycles;
    int total;

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("hold=%d", hold_cycles));
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", vectors) || !$value$plusargs("faults=%s", faults)) begin
      $display("FAIL: +vectors and +faults are required");
      $finish;
    end

    file = $fopen(faults, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", faults);
      $finish;
    end
    while ($fscanf(
        file, "%d %d %d %d", plane, row, index, cause
    ) == 4) begin
      expected_faults[fault_key(plane, row, index, cause)]++;
    end
    $fclose(file);

    file = $fopen(vectors, "r");
    if (file == 0 || $fscanf(file, "%d %d %h %d", width, height, tag, depth10) != 4) begin
      $display("FAIL: cannot read %s", vectors);
      $finish;
    end
    job_desc = '0;
    job_desc.width_tiles = WINDOW_W'(width);
    job_desc.height_rows = (ROW_W + 1)'(height);
    job_desc.reference_tag = TAG_W'(tag);
    job_desc.target_tag = 8'h77;
    job_desc.depth10 = depth10[0];
    job_start = 1'b0;
    fch_hdr_beat_valid = 1'b0;
    fch_hdr_beat = '0;
    fch_hdr_lookup_valid = 1'b0;
    fch_hdr_lookup_pos = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;

    // One vector line per cycle, driven at the falling edge
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %h %d %d %d %d %d %d %h",
        beat_valid,
        plane,
        row,
        index,
        miss,
        error,
        cause,
        data,
        lookup_valid,
        lookup_plane,
        lookup_row,
        lookup_col,
        status,
        lookup_cause,
        header
    ) == 15) begin
      fch_hdr_beat_valid = (beat_valid != 0);
      fch_hdr_beat.plane = plane[0];
      fch_hdr_beat.row = ROW_W'(row);
      fch_hdr_beat.beat = 3'(index);
      fch_hdr_beat.miss = miss[0];
      fch_hdr_beat.error = error[0];
      fch_hdr_beat.cause = fault_cause_e'(cause);
      fch_hdr_beat.data = data;
      fch_hdr_lookup_valid = (lookup_valid != 0);
      fch_hdr_lookup_pos.plane = lookup_plane[0];
      fch_hdr_lookup_pos.row = ROW_W'(lookup_row);
      fch_hdr_lookup_pos.col = COL_W'(lookup_col);
      if (lookup_valid != 0) begin
        expected.push_back('{pos: fch_hdr_lookup_pos, status: status, cause: lookup_cause,
                           header: header});
      end
      @(negedge clk);
    end
    $fclose(file);
    fch_hdr_beat_valid = 1'b0;
    fch_hdr_lookup_valid = 1'b0;

    wait_cycles = 0;
    while (!hdr_job_idle && wait_cycles < 100000) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (4) @(negedge clk);
    if (!hdr_job_idle) begin
      $display("ERROR: header manager not idle at the end");
      errors++;
    end
    if (expected.size() != 0) begin
      $display("ERROR: %0d lookups never answered", expected.size());
      errors++;
    end

    total = 0;
    foreach (expected_faults[key]) begin
      total += expected_faults[key];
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
    // Offer latency of the architecture document, for a first beat that is
    // faulted with nothing owed before it
    if ($value$plusargs("latency=%d", wait_cycles)) begin
      if (first_fault_cycle - first_beat_cycle != wait_cycles) begin
        $display("ERROR: first record offered %0d cycles after the first beat, expected %0d",
                 first_fault_cycle - first_beat_cycle, wait_cycles);
        errors++;
      end
    end
    $display("lookups %0d, faults expected %0d", lookups, total);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
