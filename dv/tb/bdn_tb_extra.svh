// Directed scenarios of the interrupt rule, APB after reset and ring ECC counts

class bdn_tb_extra extends bdn_tb_directed;

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
  endfunction

  // Codec model helpers

  function bdn_tb_codec_job codec_job(int index);
    foreach (codec.jobs[i]) if (codec.jobs[i].index == index) return codec.jobs[i];
    error($sformatf("job %0d is not in the codec model", index));
    return null;
  endfunction

  // The planned reads wait behind a huge gap until released, which also
  // keeps the frame's last write back, so the job cannot complete
  function int hold_reads(bdn_tb_codec_job job);
    int wait_before;
    if (job.reads.size() == 0) begin
      error($sformatf("job %0d has no planned reads to hold", job.index));
      return 0;
    end
    wait_before = job.reads[0].wait_before;
    job.reads[0].wait_before = 1 << 30;
    return wait_before;
  endfunction

  function void release_reads(bdn_tb_codec_job job, int wait_before);
    if (job.reads.size() > 0) job.reads[0].wait_before = wait_before;
  endfunction

  // One tile read ahead of the held plan, returned before the task ends
  task automatic read_tile(bdn_tb_codec_job job, int plane, int row, int col);
    int planned;
    planned = job.reads.size();
    job.reads.push_front(single(plane, row, col, 1, 0, 1'b0));
    while (job.reads.size() > planned || codec.ar_busy || collector.reads.size() > 0)
      @(posedge vif.clk);
    $display("[tb] read of tile %0d/%0d/%0d returned at cycle %0d", plane, row, col, cycle);
  endtask

  // Fault log drained once with the interrupt masked to the fault bits.
  // Returns the number of records read.
  task automatic drain_log(string what);
    bit [31:0] status;
    bit [31:0] entry;
    int        records;
    apb.read(12'h00C, status);
    if (!status[1]) error($sformatf("%s: IRQ_STATUS %08h without fault_logged", what, status));
    records = 0;
    forever begin
      apb.read(12'h018, entry);
      if (!entry[31]) break;
      records++;
      faults++;
      cause_records[entry[27:24]]++;
      if (!match_fault(entry))
        error($sformatf(
              "%s: fault logged: plane %0d row %0d col %0d tag %0d cause %0d (unexpected or twice)",
              what,
              entry[15],
              entry[14:6],
              entry[5:0],
              entry[23:16],
              entry[27:24]
              ));
    end
    if (records != 1) error($sformatf("%s: %0d records in the log, 1 expected", what, records));
    apb.write(12'h00C, status);
    clocks(2);
    apb.read(12'h00C, status);
    if (status[1] || vif.irq)
      error($sformatf("%s: IRQ_STATUS %08h, irq %0d after the clear", what, status, vif.irq));
  endtask

  // Waits for the interrupt, which must come within limit cycles
  task automatic expect_irq(int limit, string what);
    longint start;
    start = cycle;
    while (!vif.irq && cycle - start < longint'(limit)) @(posedge vif.clk);
    if (!vif.irq) error($sformatf("%s: no interrupt within %0d cycles", what, limit));
    else
      $display(
          "[tb] %s: interrupt at cycle %0d, %0d cycles after the read returned",
          what,
          cycle,
          cycle - start
      );
  endtask

  // No interrupt, no fault_logged and an empty log for a while
  task automatic expect_quiet(int span, string what);
    bit [31:0] status;
    bit [31:0] entry;
    longint    start;
    start = cycle;
    while (cycle - start < longint'(span)) begin
      if (vif.irq) begin
        error($sformatf("%s: interrupt at cycle %0d", what, cycle));
        break;
      end
      @(posedge vif.clk);
    end
    apb.read(12'h00C, status);
    if (status[1] || status[3]) error($sformatf("%s: IRQ_STATUS %08h", what, status));
    apb.read(12'h018, entry);
    if (entry[31]) begin
      faults++;
      cause_records[entry[27:24]]++;
      error($sformatf(
            "%s: fault logged: plane %0d row %0d col %0d tag %0d cause %0d",
            what,
            entry[15],
            entry[14:6],
            entry[5:0],
            entry[23:16],
            entry[27:24]
            ));
    end
  endtask

  function longint slot_of(bdn_tb_job_desc desc, int plane, int row, int col);
    return cfg.set_bases[desc.reference_set][2+plane] + longint'(row) * 16384 + longint'(col) * 256;
  endfunction

  // Once-per-tile rule and the interrupt. The case corrupts one luma tile
  // below the luma window and one chroma tile inside the chroma window, and
  // makes the second record read of the luma tile (its fill, once the
  // window has moved onto it) end with SLVERR.
  task automatic run_once_irq();
    bdn_tb_job_desc  desc;
    bdn_tb_codec_job job;
    bdn_tb_fault_t   first;
    bdn_tb_fault_t   other;
    int              found;
    int              held;
    longint          slot;
    longint          start;
    desc  = cfg.jobs[0];
    found = 0;
    foreach (desc.faults[i]) begin
      if (desc.faults[i].cause != 1) continue;
      if (desc.faults[i].plane == 0) first = desc.faults[i];
      else other = desc.faults[i];
      found++;
    end
    if (found != 2) begin
      error($sformatf(
            "once_irq needs one corrupt luma and one corrupt chroma tile, %0d found", found));
      return;
    end
    slot = slot_of(desc, first.plane, first.row, first.col_low);
    setup();
    apb.write(12'h010, 32'hA);
    start_job(desc, 1'b1);
    job  = codec_job(desc.index);
    held = hold_reads(job);
    clocks(3000);
    expect_quiet(10, "before any read");

    // First read: logged and raised
    read_tile(job, first.plane, first.row, first.col_low);
    expect_irq(2000, "first read of the corrupt luma tile");
    drain_log("first read of the corrupt luma tile");

    // A repeat below the window, then the window moved onto the tile so
    // that its fill ends with SLVERR. Neither may log or raise anything.
    read_tile(job, first.plane, first.row, first.col_low);
    expect_quiet(3000, "second read of the corrupt luma tile, below the window");
    for (int i = 0; i < 3; i++) read_tile(job, first.plane, first.row - 1, 0);
    start = cycle;
    while ((!dram.read_bursts_at.exists(
        slot
    ) || dram.read_bursts_at[slot] < 2) && cycle - start < 20_000)
      @(posedge vif.clk);
    if (!dram.read_bursts_at.exists(slot) || dram.read_bursts_at[slot] < 2)
      error("the window moved onto the corrupt luma tile, but its fill was never read");
    else $display("[tb] fill of the corrupt luma tile issued at cycle %0d", cycle);
    clocks(400);
    expect_quiet(3000, "fill of the corrupt luma tile with SLVERR");
    read_tile(job, first.plane, first.row, first.col_low);
    expect_quiet(3000, "third read of the corrupt luma tile, inside the window");
    expect_read(12'h104, 32'd1, "FAULT_COUNT of the CRC cause after the repeated reads");
    expect_read(12'h11C, 32'd0, "FAULT_COUNT of the read error cause after the failed fill");

    // A fault of another tile still raises it
    read_tile(job, other.plane, other.row, other.col_low);
    expect_irq(2000, "read of the corrupt chroma tile");
    drain_log("read of the corrupt chroma tile");
    expect_read(12'h104, 32'd2, "FAULT_COUNT of the CRC cause after the chroma tile");

    apb.write(12'h010, 32'hF);
    release_reads(job, held);
    finish_job(desc);
    for (int k = 1; k < cfg.jobs.size(); k++) begin
      start_job(cfg.jobs[k], 1'b1);
      finish_job(cfg.jobs[k]);
    end
    finish();
  endtask

  // An APB write whose setup phase is sampled at the first, second and
  // third rising edge after rst_n rises, each after a reset of its own. A
  // write and a read on the codec port are presented at the same edge.
  task automatic run_apb_reset();
    bit     [31:0] value;
    bit     [31:0] unused;
    bit            slverr;
    longint        released;
    for (int edge_index = 1; edge_index <= 3; edge_index++) begin
      value = 32'h0000_5A00 | 32'(edge_index);
      @(negedge vif.clk);
      reset_vif.rst_n = 1'b0;
      trace.mark("reset", 0, cycle);
      codec.flush();
      collector.flush();
      dram.reset();
      repeat (16) @(posedge vif.clk);
      @(negedge vif.clk);
      reset_vif.rst_n = 1'b1;
      released = cycle;
      repeat (edge_index - 1) begin
        @(posedge vif.clk);
        @(negedge vif.clk);
      end
      if (cycle - released != longint'(edge_index) - 1)
        error($sformatf("APB write placed %0d edges after the reset", cycle - released + 1));
      codec.probe(1'b0, 1'b0);
      apb.wait_allowance = 3;
      apb.access(1'b1, 12'h048, value, 4'hF, unused, slverr);
      apb.wait_allowance = 0;
      $display("[tb] APB write of TAGS set up at edge %0d after the reset, completed at edge %0d",
               edge_index, cycle - released + 1);
      if (slverr) error($sformatf("TAGS write at edge %0d answered PSLVERR", edge_index));
      while (!codec.idle()) @(posedge vif.clk);
      clocks(50);
      expect_read(12'h048, value, $sformatf("TAGS written at edge %0d", edge_index));
      expect_read(12'h000, 32'hBDF0_0001, "ID after the reset");
      expect_read(12'h008, 32'h0, "STATUS after the reset");
      expect_read(12'h00C, 32'h0, "IRQ_STATUS after the probes");
      expect_read(12'h018, 32'h0, "FAULT_LOG after the probes");
      expect_read(12'h028, 32'h1, "ILLEGAL_READS after the probe read");
      expect_read(12'h02C, 32'h1, "REFUSED_WRITES after the probe write");
      expect_read(12'h040, 32'h0, "FORMAT after the reset");
      expect_read(12'h0C8, 32'h0, "active TAGS after the reset");
      if (vif.irq) error("interrupt after the probes");
      apb.write(12'h048, 32'h0);
    end
    illegal_reads = 1;
    setup();
    start_job(cfg.jobs[0], 1'b1);
    foreach (cfg.jobs[k]) begin
      finish_job(cfg.jobs[k]);
      if (k + 1 < cfg.jobs.size()) start_job(cfg.jobs[k+1], 1'b1);
    end
    finish();
  endtask

  // Words of the records that the planned reads load, from the headers of
  // the preloaded reference
  function longint record_words(bdn_tb_job_desc desc, bdn_tb_burst_t reads[$]);
    longint words;
    words = 0;
    foreach (reads[i])
    for (int t = 0; t < reads[i].tiles; t++) begin
      longint    addr;
      bit [15:0] header;
      addr = cfg.set_bases[desc.reference_set][reads[i].plane] + longint'(reads[i].row) * 128 +
          (longint'(reads[i].col) + longint'(t)) * 2;
      header = {dram.read_byte(addr + 1), dram.read_byte(addr)};
      words += 2 * longint'(header[4:2]);
    end
    return words;
  endfunction

  // A flipped bit in every ring word once each job's whole reference is in
  // the ring, then the planned reads, all of them ring hits, so that every
  // loaded word is corrected and ECC_CORRECTED must count all of them
  task automatic run_ecc_sweep();
    bdn_tb_job_desc         desc;
    bdn_tb_codec_job        job;
    bit              [31:0] ecc_before;
    bit              [31:0] ecc_after;
    bit              [31:0] hits_before;
    bit              [31:0] hits_after;
    longint                 expected;
    longint                 base;
    longint                 start;
    int                     held;
    int                     tiles;
    int                     requests;
    bit                     swept;
    setup();
    ecc_injected = 1'b1;
    foreach (cfg.jobs[k]) begin
      desc  = cfg.jobs[k];
      tiles = desc.width_tiles * (desc.height_rows + desc.height_rows / 2);
      base  = echo_dram.record_reads;
      start_job(desc, 1'b1);
      job   = codec_job(desc.index);
      held  = hold_reads(job);

      // Every record in the ring and no DRAM read left
      start = cycle;
      while ((echo_dram.record_reads - base < longint'(tiles) || dram.outstanding_reads > 0) &&
             cycle - start < 200_000)
      @(posedge vif.clk);
      clocks(200);
      if (echo_dram.record_reads - base != longint'(tiles))
        error($sformatf(
              "job %0d: %0d record reads before the sweep, %0d tiles",
              desc.index,
              echo_dram.record_reads - base,
              tiles
              ));
      if (job.reads.size() != job.planned_reads)
        error($sformatf("job %0d: codec reads issued before the sweep", desc.index));

      apb.read(12'h020, ecc_before);
      apb.read(12'h150, hits_before);
      ring_sweeps_asked++;
      do begin
        @(posedge vif.clk);
        swept = 1'b1;
        foreach (ring_sweeps_done[bank])
        if (ring_sweeps_done[bank] != ring_sweeps_asked) swept = 1'b0;
      end while (!swept);
      expected = record_words(desc, job.reads);
      requests = 0;
      foreach (job.reads[i]) requests += job.reads[i].tiles;
      $display("[tb] job %0d: bit %0d flipped in every ring word at cycle %0d, %0d record words",
               desc.index, ring_sweep_bit, cycle, expected);

      release_reads(job, held);
      finish_job(desc);
      // The corrected words drain into the counter one per cycle
      clocks(2000);
      apb.read(12'h020, ecc_after);
      apb.read(12'h150, hits_after);
      $display("[tb] job %0d: ECC_CORRECTED went from %0d to %0d, %0d tile requests hit",
               desc.index, ecc_before, ecc_after, hits_after - hits_before);
      if (hits_after - hits_before != 32'(requests))
        error($sformatf(
              "job %0d: %0d ring hits, every one of %0d tile requests expected",
              desc.index,
              hits_after - hits_before,
              requests
              ));
      if (longint'(32'(ecc_after - ecc_before)) != expected)
        error($sformatf(
              "job %0d: ECC_CORRECTED counted %0d corrected words, %0d loaded",
              desc.index,
              ecc_after - ecc_before,
              expected
              ));
    end
    finish();
  endtask

  virtual task automatic run();
    case (cfg.scenario)
      "once_irq": run_once_irq();
      "apb_reset": run_apb_reset();
      "ecc_sweep": run_ecc_sweep();
      default: super.run();
    endcase
  endtask
endclass
