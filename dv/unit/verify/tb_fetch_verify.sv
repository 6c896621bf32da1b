// Testbench of the verify read unit with the tracker pool and a DRAM model

`timescale 1ns / 1ps

module tb_fetch_verify;
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;

  // Outcome of one verify read as the DRAM model answers it
  typedef enum int {
    READ_PASS,
    READ_CRC_FAIL,
    READ_ERROR,
    READ_DROP,
    READ_LATE
  } outcome_e;

  typedef struct {
    verify_request_t request;
    int              source;
    outcome_e        outcome;
    fault_cause_e    cause;
    bit              aborted;
  } case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = !clk;

  job_desc_t job_desc;
  logic job_abort;

  logic [DECOMPRESSORS-1:0] dcp_fch_verify_valid;
  verify_request_t [DECOMPRESSORS-1:0] dcp_fch_verify;
  logic [DECOMPRESSORS-1:0] fch_dcp_verify_ready;

  logic verify_tracker_valid;
  read_request_t verify_tracker_request;
  logic tracker_verify_ready;
  logic tracker_event_fire;
  read_event_t tracker_event;

  logic verify_fault_valid;
  fault_record_t verify_fault;
  logic verify_fault_ready;
  logic verify_mark_valid;
  tile_pos_t verify_mark_pos;
  fault_cause_e verify_mark_cause;
  logic verify_mark_ready;
  logic verify_idle;

  logic [DRAM_ID_W-1:0] arid;
  logic [DRAM_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [DRAM_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic tracker_fault_valid;
  fault_record_t tracker_fault;
  logic tracker_stale;
  logic tracker_idle;

  bdn_fetch_verify u_verify (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_desc              (job_desc),
      .job_abort             (job_abort),
      .dcp_fch_verify_valid  (dcp_fch_verify_valid),
      .dcp_fch_verify        (dcp_fch_verify),
      .fch_dcp_verify_ready  (fch_dcp_verify_ready),
      .verify_tracker_valid  (verify_tracker_valid),
      .verify_tracker_request(verify_tracker_request),
      .tracker_verify_ready  (tracker_verify_ready),
      .tracker_event_fire    (tracker_event_fire),
      .tracker_event         (tracker_event),
      .verify_fault_valid    (verify_fault_valid),
      .verify_fault          (verify_fault),
      .verify_fault_ready    (verify_fault_ready),
      .verify_mark_valid     (verify_mark_valid),
      .verify_mark_pos       (verify_mark_pos),
      .verify_mark_cause     (verify_mark_cause),
      .verify_mark_ready     (verify_mark_ready),
      .verify_idle           (verify_idle)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  bdn_fetch_tracker u_tracker (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_desc                (job_desc),
      .job_abort_issue         (job_abort),
      .prefetch_tracker_valid  (1'b0),
      .prefetch_tracker_request('0),
      .tracker_prefetch_ready  (),
      .miss_tracker_valid      (1'b0),
      .miss_tracker_request    ('0),
      .tracker_miss_ready      (),
      .verify_tracker_valid    (verify_tracker_valid),
      .verify_tracker_request  (verify_tracker_request),
      .tracker_verify_ready    (tracker_verify_ready),
      .index_mark_valid        (1'b0),
      .index_mark_pos          ('0),
      .index_mark_cause        (CAUSE_NONE),
      .m_axi_arid              (arid),
      .m_axi_araddr            (araddr),
      .m_axi_arlen             (arlen),
      .m_axi_arsize            (arsize),
      .m_axi_arburst           (arburst),
      .m_axi_arvalid           (arvalid),
      .m_axi_arready           (arready),
      .m_axi_rid               (rid),
      .m_axi_rdata             (rdata),
      .m_axi_rresp             (rresp),
      .m_axi_rlast             (rlast),
      .m_axi_rvalid            (rvalid),
      .m_axi_rready            (rready),
      .tracker_event_fire      (tracker_event_fire),
      .tracker_event           (tracker_event),
      .fch_hdr_beat_valid      (),
      .fch_hdr_beat            (),
      .fch_rng_fill_valid      (),
      .fch_rng_fill_word       (),
      .rng_fch_fill_ready      (1'b1),
      .fch_job_fault_valid     (tracker_fault_valid),
      .fch_job_fault           (tracker_fault),
      .job_fch_fault_ready     (1'b1),
      .fch_job_stale           (tracker_stale),
      .retire_plane            (1'b0),
      .retire_upto             ('0),
      .tracker_retire_busy     (),
      .tracker_idle            (tracker_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Settings
  string test_name;
  int seed;
  int latency_min;
  int latency_max;
  int ready_percent;
  int errors = 0;
  int reads_issued = 0;
  int stale_count = 0;
  longint cycle = 0;

  case_t cases[$];
  case_t expected_faults[$];
  case_t expected_marks[$];
  case_t feed[DECOMPRESSORS][$];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(input string message);
    $display("ERROR: %0t %s", $time, message);
    errors++;
  endtask

  // DRAM image of the reference data buffer, one entry per 16-byte word
  logic [WORD_W-1:0] dram[logic [DRAM_ADDR_W-1:0]];
  outcome_e outcome_of[logic [DRAM_ADDR_W-1:0]];

  function automatic logic [DRAM_ADDR_W-1:0] slot_address(input tile_pos_t pos);
    return {job_desc.reference_data_base[pos.plane], 12'h000} + DRAM_ADDR_W'(pos.row) * 16384 +
        DRAM_ADDR_W'(pos.col) * 256;
  endfunction

  // CRC of the tile format, one bit at a time from record bit 0
  function automatic logic [15:0] record_crc(input tile_pos_t pos, input logic [7:0] tag,
                                             input logic [DRAM_ADDR_W-1:0] base, input int words);
    logic [15:0] c;
    logic b;
    c = 16'hffff ^ {pos.plane, pos.row, pos.col} ^ {tag, 8'h00};
    for (int w = 0; w < words; w++) begin
      for (int i = 0; i < 128; i++) begin
        b = dram[base+16*w][i];
        if (w == 0 && i >= 48 && i < 64) b = 1'b0;
        c = (c[15] ^ b) ? ({c[14:0], 1'b0} ^ 16'h1021) : {c[14:0], 1'b0};
      end
    end
    return c;
  endfunction

  // Slot contents: random words, a sealed CRC, then the planted fault
  task automatic plant(input case_t c);
    logic [DRAM_ADDR_W-1:0] base;
    logic [15:0] crc;
    int words;
    base  = slot_address(c.request.pos);
    words = 2 * int'(c.request.sectors);
    for (int w = 0; w < 16; w++) begin
      dram[base+16*w] = {$urandom, $urandom, $urandom, $urandom};
    end
    crc = record_crc(c.request.pos, job_desc.reference_tag, base, words);
    dram[base][63:48] = crc;
    if (c.outcome == READ_CRC_FAIL) begin
      int w;
      int i;
      w = $urandom % words;
      i = $urandom % 128;
      if (w == 0 && i >= 48 && i < 64) i = 0;
      dram[base+16*w][i] = !dram[base+16*w][i];
    end
    outcome_of[base] = c.outcome;
  endtask

  // DRAM read model: bursts are answered whole, in order of their due time
  typedef struct {
    logic [DRAM_ID_W-1:0]   id;
    logic [DRAM_ADDR_W-1:0] addr;
    int                     beats;
    longint                 due;
    outcome_e               outcome;
  } burst_t;

  burst_t bursts[$];
  logic [DRAM_ADDR_W-1:0] read_addresses[$];

  always @(posedge clk) begin
    if (rst_n) arready <= chance(80);
    else arready <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      burst_t b;
      b.id = arid;
      b.addr = araddr;
      b.beats = int'(arlen) + 1;
      b.outcome = outcome_of.exists(araddr) ? outcome_of[araddr] : READ_PASS;
      b.due = cycle + longint'(latency_min) + longint'($urandom % (latency_max - latency_min + 1));
      if (b.outcome == READ_LATE) b.due = cycle + longint'(job_desc.read_timeout) + 40;
      reads_issued++;
      read_addresses.push_back(araddr);
      if (arsize != AXI_SIZE_16 || arburst != AXI_BURST_INCR)
        fail("verify read is not INCR of 16 bytes");
      if (b.outcome != READ_DROP) bursts.push_back(b);
    end
  end

  burst_t active;
  bit active_valid = 1'b0;
  int active_beat = 0;

  initial begin
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
  end

  always @(posedge clk) begin
    if (rvalid && rready) begin
      active_beat++;
      if (active_beat == active.beats) active_valid = 1'b0;
    end
    if (!active_valid) begin
      int pick;
      pick = -1;
      foreach (bursts[i]) if (pick < 0 && bursts[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        active = bursts[pick];
        bursts.delete(pick);
        active_valid = 1'b1;
        active_beat  = 0;
      end
    end
    rvalid <= active_valid;
    rid <= active.id;
    rdata <= dram.exists(active.addr + 16 * active_beat) ? dram[active.addr+16*active_beat] : '0;
    rresp <= (active.outcome == READ_ERROR && active_beat == active.beats / 2) ? AXI_RESP_SLVERR
        : AXI_RESP_OKAY;
    rlast <= (active_beat == active.beats - 1);
  end

  always @(posedge clk) if (rst_n && tracker_stale) stale_count++;

  // Decompressor drivers
  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_driver
    initial begin
      dcp_fch_verify_valid[d] = 1'b0;
      dcp_fch_verify[d] = '0;
      @(posedge rst_n);
      forever begin
        @(negedge clk);
        if (!dcp_fch_verify_valid[d] && feed[d].size() != 0 && chance(ready_percent)) begin
          dcp_fch_verify_valid[d] = 1'b1;
          dcp_fch_verify[d] = feed[d][0].request;
        end
        @(posedge clk);
        if (dcp_fch_verify_valid[d] && fch_dcp_verify_ready[d]) begin
          case_t c;
          c = feed[d].pop_front();
          if (c.request != dcp_fch_verify[d]) fail("driver out of step");
          #0.1 dcp_fch_verify_valid[d] = 1'b0;
        end
      end
    end
  end

  // Record and mark monitors
  always @(posedge clk) begin
    verify_fault_ready <= rst_n && chance(ready_percent);
    verify_mark_ready  <= rst_n && chance(ready_percent);
  end

  function automatic int find(ref case_t pending[$], input tile_pos_t pos);
    foreach (pending[i]) if (pending[i].request.pos == pos) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && verify_fault_valid && verify_fault_ready) begin
      int i;
      i = find(expected_faults, verify_fault.pos);
      if (i < 0) begin
        fail($sformatf("unexpected record %p", verify_fault));
      end else begin
        if (verify_fault.cause != expected_faults[i].cause || verify_fault.recovered
            || verify_fault.tag != job_desc.reference_tag) begin
          fail($sformatf("record %p, expected cause %0d", verify_fault, expected_faults[i].cause));
        end
        expected_faults.delete(i);
      end
    end
    if (rst_n && verify_mark_valid && verify_mark_ready) begin
      int i;
      i = find(expected_marks, verify_mark_pos);
      if (i < 0) begin
        fail($sformatf("unexpected mark %p", verify_mark_pos));
      end else begin
        if (verify_mark_cause != expected_marks[i].cause) begin
          fail($sformatf("mark cause %0d, expected %0d", verify_mark_cause, expected_marks[i].cause
               ));
        end
        expected_marks.delete(i);
      end
    end
    if (rst_n && tracker_fault_valid) fail("tracker logged a fault for a verify read");
  end

  // Cases
  function automatic case_t make_case(input int index, input outcome_e outcome, input int source);
    case_t c;
    c.request.pos.plane = index[0];
    c.request.pos.row = ROW_W'(index * 7 % 256);
    c.request.pos.col = COL_W'(index);
    c.request.sectors = SECTORS_W'(1 + $urandom % MAX_SECTORS);
    c.source = source;
    c.outcome = outcome;
    c.cause = (outcome == READ_PASS) ? CAUSE_HEADER : CAUSE_LENGTH;
    c.aborted = 1'b0;
    return c;
  endfunction

  task automatic add_case(input case_t c);
    cases.push_back(c);
    plant(c);
    expected_faults.push_back(c);
    if (!c.aborted) expected_marks.push_back(c);
    feed[c.source].push_back(c);
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((feed[0].size() != 0 || feed[1].size() != 0 || !verify_idle || !tracker_idle ||
                expected_faults.size() != 0 || expected_marks.size() != 0) && waited < limit);
    if (waited >= limit) fail("unit did not go idle");
  endtask

  task automatic check_addresses();
    foreach (cases[i]) begin
      int seen;
      seen = 0;
      foreach (read_addresses[j])
      if (read_addresses[j] == slot_address(cases[i].request.pos)) seen++;
      if (cases[i].aborted && seen != 0) fail($sformatf("aborted request %0d was read", i));
      if (!cases[i].aborted && seen != 1) fail($sformatf("request %0d read %0d times", i, seen));
    end
  endtask

  // Random outcomes from both decompressors, or one outcome everywhere
  task automatic run_outcomes(input int count, input int pick);
    for (int i = 0; i < count; i++) begin
      outcome_e outcome;
      outcome = (pick < 0) ? outcome_e'($urandom % 5) : outcome_e'(pick);
      add_case(make_case(i, outcome, i % DECOMPRESSORS));
    end
    wait_idle(200000);
  endtask

  // One slow read in flight, then an abort with requests queued behind it
  task automatic run_abort();
    case_t first;
    first = make_case(0, READ_PASS, 0);
    add_case(first);
    wait (reads_issued == 1);
    for (int i = 1; i < 6; i++) begin
      case_t c;
      c = make_case(i, READ_PASS, i % DECOMPRESSORS);
      c.aborted = 1'b1;
      c.cause = CAUSE_LENGTH;
      add_case(c);
    end
    repeat (20) @(posedge clk);
    @(negedge clk) job_abort = 1'b1;
    wait_idle(20000);
    @(negedge clk) job_abort = 1'b0;
  endtask

  // Back-to-back requests from both decompressors in the same cycles
  task automatic run_both();
    ready_percent = 100;
    for (int i = 0; i < 24; i++) add_case(make_case(i, outcome_e'(i % 2), i % DECOMPRESSORS));
    wait_idle(200000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency_min=%d", latency_min)) latency_min = 100;
    if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 250;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 60;
    void'($urandom(seed));

    job_desc = '0;
    job_desc.reference_tag = 8'h5a;
    job_desc.reference_data_base[0] = BASE_W'(28'h0123400);
    job_desc.reference_data_base[1] = BASE_W'(28'h0400000);
    job_desc.read_timeout = 16'd400;
    job_abort = 1'b0;

    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "pass": run_outcomes(12, int'(READ_PASS));
      "crc_fail": run_outcomes(12, int'(READ_CRC_FAIL));
      "error": run_outcomes(8, int'(READ_ERROR));
      "timeout": run_outcomes(4, int'(READ_DROP));
      "late": run_outcomes(4, int'(READ_LATE));
      "abort": run_abort();
      "both": run_both();
      "mixed": run_outcomes(40, -1);
      default: fail({"unknown test ", test_name});
    endcase

    check_addresses();
    if (test_name == "late" && stale_count == 0) fail("no stale response was seen");
    if (expected_faults.size() != 0) fail($sformatf("%0d records missing", expected_faults.size()));
    if (expected_marks.size() != 0) fail($sformatf("%0d marks missing", expected_marks.size()));
    $display("verify reads %0d, requests %0d, stale %0d, cycles %0d", reads_issued, cases.size(),
             stale_count, cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #5ms;
    $display("FAIL timeout of the testbench");
    $finish;
  end

  // Slot addresses and lengths as the interface document gives them
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      int i;
      i = -1;
      foreach (cases[j]) if (slot_address(cases[j].request.pos) == araddr) i = j;
      if (i < 0) fail($sformatf("read of an unknown address %h", araddr));
      else if (int'(arlen) != 2 * int'(cases[i].request.sectors) - 1) fail("verify read length");
    end
  end

endmodule
