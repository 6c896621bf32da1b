// Job sequence, traffic plans and end-of-test checks

class bdn_tb_env;
  virtual bdn_tb_apb_if   vif;
  virtual bdn_tb_reset_if reset_vif;
  bdn_tb_case             cfg;
  bdn_tb_collector        collector;
  bdn_tb_codec            codec;
  bdn_tb_dram             dram;
  bdn_tb_apb              apb;
  bdn_tb_trace            trace;
  bdn_tb_fill_end         fill_end;
  bdn_tb_rng              rng;
  string                  test;
  longint                 cycle;
  int                     errors;
  int                     faults;
  int                     jobs_done;
  int                     job_offset;
  int                     allowed_cause;
  int                     allowed_faults;
  int                     illegal_reads;
  int                     expected_overflow;
  // Set by a test that places correctable ring errors and checks the count itself
  bit                     ecc_injected;
  bdn_tb_fault_t          expected_faults         [$];
  // Causes logged per "tag/plane/row/col"
  int                     logged[string]              [$];
  // Write timeout records taken by slot, recovered ones only
  int                     late_recovered[longint];
  // Cycle of the last arm of each target tag
  longint                 armed_at[int];

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    vif = apb_vif;
    this.reset_vif = reset_vif;
    job_offset = 0;
    allowed_cause = -1;
    allowed_faults = 0;
    illegal_reads = 0;
    expected_overflow = 0;
    ecc_injected = 1'b0;
    this.test = test;
    this.cfg = cfg;
    rng = new(seed * 3 + 1);
    collector = new();
    codec = new(codec_vif, seed * 3 + 2, collector);
    dram = new(dram_vif, seed * 3 + 3);
    apb = new(apb_vif);
    trace = new(cfg.dir, dram_vif, codec_vif, codec);
    cycle = 0;
    errors = 0;
    faults = 0;
    jobs_done = 0;

    codec.write_source = cfg.write_source;
    codec.read_source = cfg.read_source;
    codec.bready_pct = cfg.bready_pct;
    codec.rready_pct = cfg.rready_pct;
    codec.wvalid_pct = cfg.wvalid_pct;
    dram.latency_min = cfg.latency_min;
    dram.latency_max = cfg.latency_max;
    dram.awready_pct = cfg.ready_pct[0];
    dram.wready_pct = cfg.ready_pct[1];
    dram.arready_pct = cfg.ready_pct[2];
    fill_end = null;
    if (bdn_tb_fill_end::wanted(cfg)) begin
      fill_end = new(cfg, codec_vif, dram_vif, codec, dram);
      codec.fill_end = fill_end;
      dram.fill_end = fill_end;
    end
  endfunction

  function void error(string text);
    errors++;
    $display("[tb] ERROR %s", text);
  endfunction

  // Called on every rising edge, ahead of the edge's updates
  function void tick(bit rst_n);
    cycle++;
    if (!rst_n) begin
      codec.reset();
      dram.reset();
      apb.reset();
    end else begin
      trace.tick(cycle);
      if (fill_end != null) fill_end.tick(cycle);
      codec.tick(cycle);
      dram.tick(cycle);
    end
  endfunction

  // Traffic plans

  function void split_row(ref bdn_tb_burst_t plan[$], input int plane, int row, int width,
                          int burst_max);
    int col;
    col = 0;
    while (col < width) begin
      bdn_tb_burst_t burst;
      burst.plane = plane;
      burst.row = row;
      burst.col = col;
      burst.tiles = rng.range(1, burst_max < width - col ? burst_max : width - col);
      burst.wait_before = 0;
      burst.wait_idle = 1'b0;
      burst.strobe_tile = -1;
      burst.alternate = 1'b0;
      burst.wait_writes = 1'b0;
      burst.repair = 1'b0;
      plan.push_back(burst);
      col += burst.tiles;
    end
  endfunction

  // Luma and chroma interleaved by row pairs, as the codec produces them
  function void raster_order(int height_rows, ref int planes[$], ref int rows[$]);
    for (int pair = 0; pair < height_rows / 2; pair++) begin
      planes.push_back(0);
      rows.push_back(2 * pair);
      planes.push_back(0);
      rows.push_back(2 * pair + 1);
      planes.push_back(1);
      rows.push_back(pair);
    end
  endfunction

  function int burst_limit(int configured, bit depth10);
    int limit;
    limit = depth10 ? 16 : 32;
    return configured < limit ? configured : limit;
  endfunction

  function bdn_tb_burst_t single(int plane, int row, int col, int tiles, int wait_before,
                                 bit wait_idle);
    bdn_tb_burst_t burst;
    burst.plane = plane;
    burst.row = row;
    burst.col = col;
    burst.tiles = tiles;
    burst.wait_before = wait_before;
    burst.wait_idle = wait_idle;
    burst.strobe_tile = -1;
    burst.alternate = 1'b0;
    burst.wait_writes = 1'b0;
    burst.repair = 1'b0;
    return burst;
  endfunction

  function void plan_writes(bdn_tb_job_desc desc, bdn_tb_codec_job job);
    int planes[$];
    int rows  [$];
    if (desc.write_plan.size() > 0) begin
      job.writes = desc.write_plan;
      return;
    end
    raster_order(desc.height_rows, planes, rows);
    foreach (planes[i])
    split_row(job.writes, planes[i], rows[i], desc.width_tiles, burst_limit(
              cfg.write_burst_max, desc.depth10));
  endfunction

  function void plan_reads(bdn_tb_job_desc desc, bdn_tb_codec_job job);
    int planes[$];
    int rows[$];
    int limit;
    int width;
    int chroma_rows;
    limit = burst_limit(cfg.read_burst_max, desc.depth10);
    width = desc.width_tiles;
    chroma_rows = desc.height_rows / 2;
    case (desc.read_pattern)
      "none":  ;
      "plan":  job.reads = desc.read_plan;
      "raster": begin
        raster_order(desc.height_rows, planes, rows);
        foreach (planes[i]) split_row(job.reads, planes[i], rows[i], width, limit);
      end
      "plane": begin
        for (int row = 0; row < desc.height_rows; row++) split_row(job.reads, 0, row, width, limit);
        for (int row = 0; row < chroma_rows; row++) split_row(job.reads, 1, row, width, limit);
      end
      "motion": begin
        // Whole rows in raster order for coverage, with extra bursts a few
        // rows above and below and some repeats, like a motion search
        raster_order(desc.height_rows, planes, rows);
        foreach (planes[i]) begin
          int plane_rows;
          plane_rows = planes[i] == 0 ? desc.height_rows : chroma_rows;
          split_row(job.reads, planes[i], rows[i], width, limit);
          repeat (rng.range(
              0, 3
          )) begin
            bdn_tb_burst_t burst;
            int            row;
            int            col;
            row = rows[i] + rng.range(-desc.spread, desc.spread);
            if (row < 0) row = 0;
            if (row >= plane_rows) row = plane_rows - 1;
            col = rng.range(0, width - 1);
            burst = single(
                planes[i],
                row,
                col,
                rng.range(
                    1, width - col < limit ? width - col : limit
                ),
                0,
                1'b0
            );
            job.reads.push_back(burst);
            if (rng.percent(desc.repeat_pct)) job.reads.push_back(burst);
          end
        end
      end
      "single": begin
        // Isolated one-tile reads, each after the previous has returned
        raster_order(desc.height_rows, planes, rows);
        foreach (planes[i])
        for (int col = 0; col < width; col++)
        job.reads.push_back(single(planes[i], rows[i], col, 1, desc.single_gap, 1'b1));
      end
      "hits": begin
        int window;
        // Right at job start the first rows are still being filled (merge)
        split_row(job.reads, 0, 0, width, limit);
        split_row(job.reads, 1, 0, width, limit);
        // After the prefetch has settled, rows inside both windows (hits)
        window = desc.window_rows[1] < chroma_rows ? desc.window_rows[1] : chroma_rows;
        for (int row = 0; row < window; row++) begin
          for (int col = 0; col < width; col++)
          job.reads.push_back(
              single(1, row, col, 1, row == 0 && col == 0 ? 4000 : 0, row == 0 && col == 0));
        end
        window = desc.window_rows[0] < desc.height_rows ? desc.window_rows[0] : desc.height_rows;
        for (int row = 0; row < window; row++)
        for (int col = 0; col < width; col++) job.reads.push_back(single(0, row, col, 1, 0, 1'b0));
        // Far below both windows (misses), then the whole frame in raster
        // order, which walks both windows down
        job.reads.push_back(single(
                            0, desc.height_rows - 1, 0, width < limit ? width : limit, 0, 1'b1));
        job.reads.push_back(single(1, chroma_rows - 1, 0, width < limit ? width : limit, 0, 1'b0));
        raster_order(desc.height_rows, planes, rows);
        foreach (planes[i]) split_row(job.reads, planes[i], rows[i], width, limit);
      end
      default: error($sformatf("unknown read pattern %s", desc.read_pattern));
    endcase
    if (desc.read_limit > 0) while (job.reads.size() > desc.read_limit) void'(job.reads.pop_back());
    if (job.reads.size() > 0 && desc.read_delay > 0) job.reads[0].wait_before += desc.read_delay;
  endfunction

  function bdn_tb_codec_job make_job(bdn_tb_job_desc desc);
    bdn_tb_codec_job job;
    job = new();
    job.index = desc.index;
    job.depth10 = desc.depth10;
    job.parity = desc.frame_parity;
    job.reads_first = desc.reads_first;
    job.target = new(desc.width_tiles, desc.height_rows, desc.depth10);
    if (!job.target.load_plane(0, desc.frame_luma) || !job.target.load_plane(1, desc.frame_chroma))
      error($sformatf("job %0d: frame files missing", desc.index));
    if (desc.alt_luma != "") begin
      job.alternate = new(desc.width_tiles, desc.height_rows, desc.depth10);
      if (!job.alternate.load_plane(
              0, desc.alt_luma
          ) || !job.alternate.load_plane(
              1, desc.alt_chroma
          ))
        error($sformatf("job %0d: second frame files missing", desc.index));
    end
    if (desc.read_pattern != "none") begin
      job.reference = new(desc.width_tiles, desc.height_rows, desc.depth10);
      if (!job.reference.load_reads(desc.reads_path))
        error($sformatf("job %0d: expected reads missing", desc.index));
    end
    plan_writes(desc, job);
    plan_reads(desc, job);
    $display("[tb] job %0d: %s %0dx%0d tiles, %0d write bursts, %0d read bursts (%s)", desc.index,
             desc.depth10 ? "P010" : "NV12", desc.width_tiles, desc.height_rows, job.writes.size(),
             job.reads.size(), desc.read_pattern);
    return job;
  endfunction

  // Registers

  task automatic write_descriptor(bdn_tb_job_desc desc);
    bit [31:0] value;
    longint    target[4];
    longint    ref_bases[4];
    target = cfg.set_bases[desc.target_set];
    ref_bases = cfg.set_bases[desc.reference_set];
    if (!cfg.set_known[desc.target_set] || !cfg.set_known[desc.reference_set])
      error($sformatf("job %0d: buffer set not described", desc.index));
    apb.write(12'h040, {29'd0, desc.frame_parity, desc.conceal_slverr, desc.depth10});
    apb.write(12'h044, 32'(desc.height_rows) << 16 | 32'(desc.width_tiles));
    apb.write(12'h048, 32'(desc.reference_tag) << 8 | 32'(desc.target_tag));
    value = 32'(desc.trailing_rows[1]) << 24 | 32'(desc.window_rows[1]) << 16;
    value |= 32'(desc.trailing_rows[0]) << 8 | 32'(desc.window_rows[0]);
    apb.write(12'h04C, value);
    apb.write(12'h050, 32'(desc.luma_sectors));
    apb.write(12'h054, 32'(desc.write_timeout) << 16 | 32'(desc.read_timeout));
    apb.write(12'h058,
              32'(desc.conceal[2]) << 20 | 32'(desc.conceal[1]) << 10 | 32'(desc.conceal[0]));
    for (int i = 0; i < 4; i++) apb.write(12'h060 + 12'(4 * i), 32'(target[i] >> 12));
    for (int i = 0; i < 4; i++) apb.write(12'h070 + 12'(4 * i), 32'(ref_bases[i] >> 12));
  endtask

  function bit [31:0] shadow_value(bdn_tb_job_desc desc, int offset);
    longint target[4];
    longint ref_bases[4];
    target = cfg.set_bases[desc.target_set];
    ref_bases = cfg.set_bases[desc.reference_set];
    case (offset)
      'h40: return {29'd0, desc.frame_parity, desc.conceal_slverr, desc.depth10};
      'h44: return 32'(desc.height_rows) << 16 | 32'(desc.width_tiles);
      'h48: return 32'(desc.reference_tag) << 8 | 32'(desc.target_tag);
      'h4C:
      return 32'(desc.trailing_rows[1]) << 24 | 32'(desc.window_rows[1]) << 16 |
          32'(desc.trailing_rows[0]) << 8 | 32'(desc.window_rows[0]);
      'h50: return 32'(desc.luma_sectors);
      'h54: return 32'(desc.write_timeout) << 16 | 32'(desc.read_timeout);
      'h58: return 32'(desc.conceal[2]) << 20 | 32'(desc.conceal[1]) << 10 | 32'(desc.conceal[0]);
      'h5C: return 0;
      default:
      return offset < 'h70 ? 32'(target[(offset-'h60)/4] >> 12) :
          32'(ref_bases[(offset-'h70)/4] >> 12);
    endcase
  endfunction

  // The active copy must mirror what was armed
  task automatic check_active_copy(bdn_tb_job_desc desc);
    bit [31:0] value;
    for (int offset = 'h40; offset <= 'h7C; offset += 4) begin
      if (offset == 'h5C) continue;
      apb.read(12'(offset + 'h80), value);
      if (value != shadow_value(desc, offset))
        error($sformatf(
              "job %0d: active copy %03h reads %08h, %08h armed",
              desc.index,
              offset + 'h80,
              value,
              shadow_value(
                  desc, offset
              )
              ));
    end
  endtask

  // A logged fault that the test expects is taken off the list
  function bit match_fault(bit [31:0] entry);
    foreach (expected_faults[i]) begin
      bdn_tb_fault_t fault;
      fault = expected_faults[i];
      if (int'(entry[15]) == fault.plane && int'(entry[14:6]) == fault.row &&
          int'(entry[5:0]) >= fault.col_low && int'(entry[5:0]) <= fault.col_high &&
          int'(entry[23:16]) == fault.tag && int'(entry[27:24]) == fault.cause &&
          (fault.recovered < 0 || int'(entry[28]) == fault.recovered)) begin
        if (fault.cause == 11 && !header_write_fault(entry)) continue;
        $display(
            "[tb] fault logged as expected at cycle %0d: plane %0d row %0d col %0d tag %0d cause %0d recovered %0d",
            cycle, entry[15], entry[14:6], entry[5:0], entry[23:16], entry[27:24], entry[28]);
        expected_faults.delete(i);
        if (int'(entry[27:24]) >= 9 && int'(entry[27:24]) <= 11 && !entry[28])
          first_attempt_pending(entry);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A write timeout of a tile whose write the DRAM model answered past the
  // write timeout, or not yet, is the block's right whatever the case lists
  function bit late_write_fault(bit [31:0] entry);
    if (int'(entry[27:24]) != 10) return 1'b0;
    foreach (cfg.jobs[i]) begin
      longint slot;
      if (cfg.jobs[i].target_tag != int'(entry[23:16])) continue;
      slot = cfg.set_bases[cfg.jobs[i].target_set][2+int'(entry[15])] +
          longint'(entry[14:6]) * 16384 + longint'(entry[5:0]) * 256;
      if (dram.take_late(slot)) begin
        if (entry[28]) late_recovered[slot] = 1;
        $display(
            "[tb] fault logged for a write answered past the write timeout at cycle %0d: plane %0d row %0d col %0d tag %0d recovered %0d",
            cycle, entry[15], entry[14:6], entry[5:0], entry[23:16], entry[28]);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A header line write record must name the first tile of a line write
  // that DRAM failed in its job
  function bit header_write_fault(bit [31:0] entry);
    string seen;
    seen = "";
    foreach (cfg.jobs[i]) begin
      longint line;
      longint since;
      if (cfg.jobs[i].target_tag != int'(entry[23:16])) continue;
      line = cfg.set_bases[cfg.jobs[i].target_set][int'(entry[15])] +
          longint'(entry[14:6]) * 128 + longint'(entry[5:3]) * 16;
      since = armed_at.exists(cfg.jobs[i].target_tag) ? armed_at[cfg.jobs[i].target_tag] : 0;
      if (dram.claim_line_fault(line, int'(entry[5:0]), entry[28], since)) return 1'b1;
      seen = {seen, dram.failed_line_writes(line, since)};
    end
    $display(
        "[tb] cause 11 record for plane %0d row %0d col %0d recovered %0d at cycle %0d fits no failed write of its line, failed writes:%s",
        entry[15], entry[14:6], entry[5:0], entry[28], cycle, seen);
    return 1'b0;
  endfunction

  // The record of a write's second failed attempt must come after its
  // first attempt's
  function void first_attempt_pending(bit [31:0] entry);
    foreach (expected_faults[i]) begin
      bdn_tb_fault_t fault;
      fault = expected_faults[i];
      if (int'(entry[15]) == fault.plane && int'(entry[14:6]) == fault.row &&
          int'(entry[5:0]) >= fault.col_low && int'(entry[5:0]) <= fault.col_high &&
          int'(entry[23:16]) == fault.tag && fault.cause >= 9 && fault.cause <= 11 &&
          fault.recovered == 1)
        error($sformatf(
              "fault of the second attempt logged before the first: plane %0d row %0d col %0d tag %0d cause %0d",
              entry[15],
              entry[14:6],
              entry[5:0],
              entry[23:16],
              entry[27:24]
              ));
    end
  endfunction

  // Injected fault of a tile, by its tag, for the error messages
  function string fault_note(int tag, int plane, int row, int col);
    return collector.noted($sformatf("t%0d/%0d/%0d/%0d", tag, plane, row, col));
  endfunction

  virtual task automatic service_irq();
    bit    [31:0] status;
    bit    [31:0] entry;
    string        key;
    if (!vif.irq) return;
    // Clear the status before draining, so that a record logged during the
    // drain raises the interrupt again
    apb.read(12'h00C, status);
    apb.write(12'h00C, status);
    if (status[1] || status[3]) begin
      forever begin
        apb.read(12'h018, entry);
        if (!entry[31]) break;
        faults++;
        key = $sformatf("t%0d/%0d/%0d/%0d", entry[23:16], entry[15], entry[14:6], entry[5:0]);
        logged[key].push_back(int'(entry[27:24]));
        if (match_fault(entry)) continue;
        if (late_write_fault(entry)) continue;
        if (int'(entry[27:24]) == allowed_cause) begin
          allowed_faults++;
          $display("[tb] fault logged as expected: plane %0d row %0d col %0d cause %0d", entry[15],
                   entry[14:6], entry[5:0], entry[27:24]);
          continue;
        end
        error($sformatf(
              "fault logged: plane %0d row %0d col %0d tag %0d cause %0d recovered %0d%s",
              entry[15],
              entry[14:6],
              entry[5:0],
              entry[23:16],
              entry[27:24],
              entry[28],
              fault_note(
                  int'(entry[23:16]), int'(entry[15]), int'(entry[14:6]), int'(entry[5:0])
              )
              ));
      end
    end
    if (status[2]) error("abort_done raised without an abort");
  endtask

  task automatic wait_status(bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] status;
    forever begin
      service_irq();
      apb.read(12'h008, status);
      if ((status & mask) == value) break;
      repeat (8) @(posedge vif.clk);
    end
  endtask

  task automatic wait_job_count(int count);
    bit [31:0] value;
    forever begin
      service_irq();
      apb.read(12'h014, value);
      if (value >= count) begin
        if (value > count) error($sformatf("JOB_COUNT %0d, at most %0d expected", value, count));
        check_not_early(count - 1 + job_offset);
        break;
      end
      repeat (16) @(posedge vif.clk);
    end
  endtask

  // A job may only complete once the codec has presented every write of
  // its frame. The repeat of a rejected tile is left out, because it may
  // come after the job has completed.
  function void check_not_early(int index);
    foreach (codec.jobs[i]) begin
      int pending;
      if (codec.jobs[i].index != index) continue;
      pending = 0;
      foreach (codec.jobs[i].writes[k]) if (!codec.jobs[i].writes[k].repair) pending++;
      if (pending > 0)
        error($sformatf(
              "job %0d completed at cycle %0d with %0d of its write bursts not yet issued",
              index,
              cycle,
              pending
              ));
    end
  endfunction

  task automatic start_job(bdn_tb_job_desc desc, bit wait_active);
    bdn_tb_codec_job job;
    bdn_tb_job_stats stats;
    wait_status(32'h2, 32'h0, "shadow free");
    foreach (desc.faults[i]) expected_faults.push_back(desc.faults[i]);
    for (int plane = 0; plane < 2; plane++)
      dram.watch(cfg.set_bases[desc.target_set][plane], cfg.set_bases[desc.target_set][2+plane],
                 desc.write_timeout);
    write_descriptor(desc);
    armed_at[desc.target_tag] = cycle;
    apb.write(12'h004, 32'h1);
    trace.mark("arm", desc.index, cycle);
    job = make_job(desc);
    if (wait_active) begin
      wait_status(32'h3, 32'h1, "job active");
      check_active_copy(desc);
    end
    codec.add_job(job);
    codec.released = desc.index;
    stats = collector.job(desc.index);
    stats.latency_limit = desc.check_latency_max;
  endtask

  task automatic finish_job(bdn_tb_job_desc desc);
    bdn_tb_job_stats stats;
    longint          target     [4];
    int              mismatches;
    wait_job_count(desc.index + 1 - job_offset);
    trace.mark("done", desc.index, cycle);
    read_counters(desc.index);
    if (fill_end != null) fill_end.finish_job(desc, apb);
    jobs_done++;
    stats = collector.job(desc.index);
    $display("[tb] job %0d done at cycle %0d", desc.index, cycle);
    stats.report();

    if (desc.expect_path != "none") begin
      int repair;
      repair = -1;
      foreach (desc.write_plan[i]) if (desc.write_plan[i].repair) repair = 2;
      // A repeat refused as a late access is answered after the job ends
      if (repair == 2) begin
        while (!collector.repair_resp.exists(desc.index)) @(posedge vif.clk);
        repair = collector.repair_resp[desc.index] == 0 ? 1 : 0;
      end
      target = cfg.set_bases[desc.target_set];
      mismatches = dram.compare(desc.expect_path, target, 10, repair);
      if (mismatches != 0)
        error($sformatf("job %0d: DRAM image differs from the model", desc.index));
    end
    if (desc.check_latency_max > 0 && stats.read_first.maximum() > longint'(desc.check_latency_max))
      error($sformatf(
            "job %0d: first-beat latency max %0d exceeds %0d cycles",
            desc.index,
            stats.read_first.maximum(),
            desc.check_latency_max
            ));
    if (desc.check_latency_p99 > 0 && stats.read_first.percentile(
            99.0
        ) > longint'(desc.check_latency_p99))
      error($sformatf(
            "job %0d: first-beat latency p99 %0d exceeds %0d cycles",
            desc.index,
            stats.read_first.percentile(
                99.0
            ),
            desc.check_latency_p99
            ));
    if (desc.check_read_rate > 0.0 && stats.read_rate() < desc.check_read_rate)
      error($sformatf(
            "job %0d: decompress %0.2f samples/clock, %0.2f required",
            desc.index,
            stats.read_rate(),
            desc.check_read_rate
            ));
    if (desc.check_write_rate > 0.0 && stats.write_rate() < desc.check_write_rate)
      error($sformatf(
            "job %0d: compress %0.2f samples/clock, %0.2f required",
            desc.index,
            stats.write_rate(),
            desc.check_write_rate
            ));
    if (desc.read_pattern == "hits") report_record_reads(desc);
  endtask

  // Bandwidth and tile counters at the job end, for the tiering check
  task automatic read_counters(int index);
    bit [31:0] value;
    if (!trace.counters) return;
    for (int offset = 'h140; offset <= 'h15C; offset += 4) begin
      apb.read(12'(offset), value);
      trace.counter(index, cycle, 12'(offset), value);
    end
  endtask

  // DRAM record reads per reference tile, which tells hits from misses
  function void report_record_reads(bdn_tb_job_desc desc);
    longint ref_bases[4];
    int     histogram[int];
    ref_bases = cfg.set_bases[desc.reference_set];
    for (int plane = 0; plane < 2; plane++) begin
      int rows;
      rows = plane == 0 ? desc.height_rows : desc.height_rows / 2;
      for (int row = 0; row < rows; row++)
      for (int col = 0; col < desc.width_tiles; col++) begin
        longint addr;
        int     count;
        addr  = ref_bases[2+plane] + row * 16384 + col * 256;
        count = dram.read_bursts_at.exists(addr) ? dram.read_bursts_at[addr] : 0;
        if (histogram.exists(count)) histogram[count]++;
        else histogram[count] = 1;
      end
    end
    foreach (histogram[count])
    $display("[tb] reference tiles with %0d DRAM record reads: %0d", count, histogram[count]);
  endfunction

  virtual task automatic final_checks();
    bit [31:0] value;
    apb.read(12'h014, value);
    if (value != cfg.jobs.size() - job_offset)
      error($sformatf("JOB_COUNT %0d, %0d expected", value, cfg.jobs.size() - job_offset));
    apb.read(12'h008, value);
    if (value[3:0] != 4'h0)
      error($sformatf("STATUS %08h after the last job, idle expected", value));
    service_irq();
    apb.read(12'h018, value);
    if (value[31]) error($sformatf("FAULT_LOG not empty: %08h", value));
    apb.read(12'h01C, value);
    if (value != expected_overflow) error($sformatf("FAULT_OVERFLOW %0d", value));
    apb.read(12'h020, value);
    if (value != 0 && !ecc_injected)
      error($sformatf("ECC_CORRECTED %0d with no injected error", value));
    apb.read(12'h024, value);
    if (value != cfg.expect_stale)
      error($sformatf("STALE_COUNT %0d, %0d expected", value, cfg.expect_stale));
    foreach (expected_faults[i])
      error($sformatf(
            "expected fault not logged: plane %0d row %0d col %0d to %0d tag %0d cause %0d recovered %0d%s",
            expected_faults[i].plane,
            expected_faults[i].row,
            expected_faults[i].col_low,
            expected_faults[i].col_high,
            expected_faults[i].tag,
            expected_faults[i].cause,
            expected_faults[i].recovered,
            fault_note(
                expected_faults[i].tag,
                expected_faults[i].plane,
                expected_faults[i].row,
                expected_faults[i].col_low
            )
            ));
    foreach (dram.required_late[i])
      if (!late_recovered.exists(dram.required_late[i]))
        error($sformatf(
              "record write at %010h held past the write timeout, but no recovered write_timeout record for it",
              dram.required_late[i]
              ));
    apb.read(12'h028, value);
    if (value != illegal_reads)
      error($sformatf("ILLEGAL_READS %0d, %0d expected", value, illegal_reads));
    apb.read(12'h000, value);
    if (value != 32'hBDF0_0001) error($sformatf("ID %08h", value));
    if (!codec.idle()) error("codec model still has traffic");
    if (allowed_faults > 1 + (cfg.reset_job >= 0 ? 1 : 0))
      error($sformatf("%0d partial-write faults for the probe writes", allowed_faults));
    collector.report_lost();
    $display(
        "[tb] dram: %0d read bursts (%0d beats), %0d write bursts (%0d beats), %0d reads outstanding at most",
        dram.read_bursts, dram.read_beats, dram.write_bursts, dram.write_beats,
        dram.max_outstanding_reads);
    $display("[tb] dram: read data held by RREADY low for %0d cycles, %0d at most in a row",
             dram.read_stall_cycles, dram.read_stall_longest);
    if (dram.max_outstanding_reads > 32)
      error($sformatf("%0d DRAM reads outstanding, 32 at most", dram.max_outstanding_reads));
    trace.close();
  endtask

  // Reset in mid-traffic with every model reset alongside, then a write, a
  // read and a register read in the first cycle after reset. The job that was
  // cut off is run again from the start.
  task automatic reset_in_traffic(bdn_tb_job_desc desc);
    bit [31:0] value;
    $display(
        "[tb] reset at cycle %0d in job %0d with %0d reads and %0d writes outstanding, %0d DRAM reads",
        cycle, desc.index, collector.reads.size(), collector.writes.size(), dram.outstanding_reads);
    @(negedge vif.clk);
    reset_vif.rst_n = 1'b0;
    trace.mark("reset", desc.index, cycle);
    codec.flush();
    collector.flush();
    dram.reset();
    repeat (16) @(posedge vif.clk);
    @(negedge vif.clk);
    reset_vif.rst_n = 1'b1;
    codec.probe(desc.depth10, desc.frame_parity);
    allowed_cause = 12;
    apb.wait_allowance = 3;
    apb.read(12'h000, value);
    apb.wait_allowance = 0;
    if (value != 32'hBDF0_0001) error($sformatf("ID reads %08h right after reset", value));
    while (!codec.idle()) @(posedge vif.clk);
    repeat (50) @(posedge vif.clk);
    service_irq();
    apb.read(12'h028, value);
    if (value != 1) error($sformatf("ILLEGAL_READS %0d after the probe read, 1 expected", value));
    apb.read(12'h014, value);
    if (value != 0) error($sformatf("JOB_COUNT %0d after reset", value));
    apb.read(12'h008, value);
    if (value[3:0] != 4'h0) error($sformatf("STATUS %08h after reset, idle expected", value));
    apb.write(12'h010, 32'hF);
    allowed_cause = -1;
    job_offset = desc.index;
    illegal_reads = 1;
    collector.jobs.delete(desc.index);
  endtask

  virtual task automatic run();
    bit [31:0] value;
    foreach (cfg.preloads[i]) if (!dram.preload(cfg.preloads[i])) error("preload failed");
    dram.rules = cfg.dram_rules;
    apb.read(12'h000, value);
    if (value != 32'hBDF0_0001) error($sformatf("ID reads %08h", value));
    apb.write(12'h010, 32'hF);

    start_job(cfg.jobs[0], 1'b1);
    foreach (cfg.jobs[k]) begin
      if (k == cfg.reset_job) begin
        if (cfg.back_to_back) error("reset in traffic is run with one job at a time only");
        repeat (cfg.reset_after) @(posedge vif.clk);
        reset_in_traffic(cfg.jobs[k]);
        start_job(cfg.jobs[k], 1'b1);
      end
      if (cfg.back_to_back && k + 1 < cfg.jobs.size()) start_job(cfg.jobs[k+1], 1'b0);
      finish_job(cfg.jobs[k]);
      if (!cfg.back_to_back && k + 1 < cfg.jobs.size()) start_job(cfg.jobs[k+1], 1'b1);
      if (cfg.idle_probe && k + 2 == cfg.jobs.size()) begin
        // A write and a read in the cycle after the last write response of
        // the last frame, with no shadow armed: both wait for the drain and
        // then get SLVERR. The write may be logged as a partial write.
        codec.probe_after_last = 1'b1;
        allowed_cause = 12;
        illegal_reads++;
      end
    end
    while (!codec.idle()) @(posedge vif.clk);
    repeat (100) @(posedge vif.clk);
    final_checks();
  endtask

  function int total_errors();
    return errors + collector.errors + dram.errors + apb.errors + cfg.errors + trace.errors +
        (fill_end != null ? fill_end.errors : 0);
  endfunction
endclass
