// Verify reads of corrupt tiles that end before the prefetch walk reaches the tile

// Each corrupt tile of a job is taken in turn. Its header row read is held,
// so the codec's read of the tile misses and the walk stops ahead of the
// tile. The miss and its verify read run to the end and the fault is
// logged. Only then is the header row released, and once the walk has
// filled the tile it is read twice more, which the fault mark must conceal
// at lookup.
class bdn_tb_verify_ahead extends bdn_tb_verify_fill;

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    hold_records = cfg.scenario != "verify_ahead";
  endfunction

  virtual task automatic run_target(bdn_tb_job_desc desc, bdn_tb_codec_job job,
                                    bdn_tb_verify_target target, int offset);
    longint        start;
    longint        taken;
    longint        verified;
    longint        released;
    longint        last_beat;
    bit     [31:0] earlier   [4];
    bit     [31:0] later     [4];
    string         what;
    string         counts;
    if (cfg.scenario != "verify_ahead") begin
      super.run_target(desc, job, target, offset);
      return;
    end
    what  = $sformatf("job %0d %s", desc.index, target.name());

    // Miss while the header row is held
    start = cycle;
    while (target.row_read == null && cycle - start < WAIT) @(posedge vif.clk);
    if (target.row_read == null) begin
      error($sformatf("%s: no header row read of its row within %0d cycles", what, WAIT));
      return;
    end
    tile_counters(earlier);
    present(job, target, taken);
    start = cycle;
    while (target.miss == null && cycle - start < WAIT) @(posedge vif.clk);
    if (target.miss == null) begin
      error($sformatf("%s: no record read for the miss within %0d cycles", what, WAIT));
      release_txn(target.row_read);
      return;
    end
    tile_counters(later);
    counts = added(earlier, later);
    $display("[tb] verify ahead: %s read taken at cycle %0d with its header row held: %s", what,
             taken, counts);
    if (later[2] - earlier[2] != 1 || later[3] != earlier[3])
      error($sformatf(
            "%s: the read with the header row held added %s, a miss expected", what, counts));

    // Miss decoded and verified, fault logged, header row still held
    start = cycle;
    while (target.verify == null && cycle - start < WAIT) @(posedge vif.clk);
    if (target.verify == null) begin
      error($sformatf("%s: no verify read within %0d cycles of the miss", what, WAIT));
      release_txn(target.row_read);
      return;
    end
    while (in_flight(target.verify)) @(posedge vif.clk);
    verified = cycle;
    expect_irq(2000, what);
    drain_log(what);
    cause_expected[target.cause]++;
    expect_read(12'h100 + 12'(4 * target.cause), 32'(cause_expected[target.cause]), $sformatf(
                "%s: FAULT_COUNT of cause %0d", what, target.cause));
    if (target.fill != null)
      error($sformatf(
            "%s: record read at cycle %0d before the header row was released",
            what,
            target.fill.issued
            ));

    // Walk released, then its fill of the tile, if it makes one
    released = cycle;
    release_txn(target.row_read);
    while (target.fill == null && cycle - released < WAIT) @(posedge vif.clk);
    if (target.fill != null) begin
      while (in_flight(target.fill)) @(posedge vif.clk);
      last_beat = cycle;
      $display(
          "[tb] verify ahead: %s verify read ended at cycle %0d, header row released at %0d, fill issued at %0d, last beat at %0d",
          what, verified, released, target.fill.issued, last_beat);
    end else begin
      $display(
          "[tb] verify ahead: %s verify read ended at cycle %0d, header row released at %0d, no fill of the tile within %0d cycles",
          what, verified, released, WAIT);
    end

    // Reads after the walk
    clocks(offset);
    late_read(job, target, $sformatf("%s first read after the walk", what));
    clocks(LATE_GAP);
    late_read(job, target, $sformatf("%s second read after the walk", what));
    expect_quiet(300, $sformatf("%s after the reads", what));
  endtask

  // The walk may skip a tile that is already marked faulted
  virtual function void check_record_reads(bdn_tb_verify_target target, string what);
    if (cfg.scenario != "verify_ahead") begin
      super.check_record_reads(target, what);
      return;
    end
    if (target.record_reads < 1 || target.record_reads > 2)
      error($sformatf(
            "%s: %0d record reads of the header's length, the miss and at most one fill expected",
            what,
            target.record_reads
            ));
  endfunction

  virtual task automatic run();
    if (cfg.scenario == "verify_ahead") run_verify_fill();
    else super.run();
  endtask
endclass
