// Verify reads of corrupt tiles whose miss is decoded while their fill is in flight

class bdn_tb_verify_target;
  int             plane;
  int             row;
  int             col;
  int             cause;
  int             sectors;
  longint         slot;
  longint         header_row;
  bdn_tb_dram_txn row_read;
  bdn_tb_dram_txn miss;
  bdn_tb_dram_txn fill;
  bdn_tb_dram_txn verify;
  bit             seen[longint];
  int             record_reads;
  int             verify_reads;
  string          verify_cycles;

  function new(int plane, int row, int col, int cause);
    this.plane = plane;
    this.row = row;
    this.col = col;
    this.cause = cause;
    sectors = 0;
    slot = 0;
    header_row = 0;
    row_read = null;
    miss = null;
    fill = null;
    verify = null;
    record_reads = 0;
    verify_reads = 0;
    verify_cycles = "";
  endfunction

  function string name();
    return $sformatf("tile %0d/%0d/%0d", plane, row, col);
  endfunction
endclass

// Each corrupt tile of a job is taken in turn. Its header row read is held
// so that the codec's read of the tile misses, and the miss's record read is
// held until the prefetch fill of the tile has been issued. The fill is then
// held until the verify read has ended and the fault has been logged, so the
// verify mark reaches the tile while its fill is still in a tracker. Later
// reads come after the fill's last beat and long after it.
class bdn_tb_verify_fill extends bdn_tb_extra;
  localparam longint HOLD = longint'(1) << 40;
  // Cycles to wait for each DRAM read the sequence needs
  localparam longint WAIT = 6000;
  // Gap before each read that must be concealed at lookup
  localparam int LATE_GAP = 600;

  bdn_tb_verify_target targets       [ $];
  bit                  watching;
  bit                  hold_records;
  int                  offset_index;
  int                  cause_expected[16];

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    watching = 1'b0;
    hold_records = 1'b1;
    offset_index = 0;
    foreach (cause_expected[i]) cause_expected[i] = 0;
  endfunction

  // Header row and slot reads of the targets, as the DRAM model takes them
  function void scan();
    foreach (dram.r_pending[i]) begin
      bdn_tb_dram_txn txn;
      txn = dram.r_pending[i];
      foreach (targets[k]) begin
        bdn_tb_verify_target target;
        target = targets[k];
        if (txn.addr == target.header_row && txn.len == 7 && target.row_read == null) begin
          target.row_read = txn;
          txn.ready = HOLD;
          $display("[tb] verify fill: header row of %s issued at cycle %0d, held", target.name(),
                   txn.issued);
        end
        if (txn.addr != target.slot || target.seen.exists(txn.issued)) continue;
        target.seen[txn.issued] = 1'b1;
        if (txn.len + 1 == 2 * target.sectors) begin
          target.record_reads++;
          if (target.miss == null) begin
            target.miss = txn;
            if (hold_records) txn.ready = HOLD;
          end else if (target.fill == null) begin
            target.fill = txn;
            if (hold_records) txn.ready = HOLD;
          end
          $display("[tb] verify fill: %s record read %0d (%0d beats) issued at cycle %0d",
                   target.name(), target.record_reads, txn.len + 1, txn.issued);
        end else begin
          target.verify_reads++;
          target.verify_cycles = {target.verify_cycles, $sformatf(" %0d", txn.issued)};
          if (target.verify == null) target.verify = txn;
          $display("[tb] verify fill: %s verify read %0d (%0d beats) issued at cycle %0d",
                   target.name(), target.verify_reads, txn.len + 1, txn.issued);
        end
      end
    end
  endfunction

  task automatic watch();
    while (watching) begin
      scan();
      @(posedge vif.clk);
    end
  endtask

  function void release_txn(bdn_tb_dram_txn txn);
    if (txn != null && txn.ready >= HOLD) txn.ready = cycle + 1;
  endfunction

  function bit in_flight(bdn_tb_dram_txn txn);
    foreach (dram.r_pending[i]) if (dram.r_pending[i] == txn) return 1'b1;
    return 1'b0;
  endfunction

  // One tile read ahead of the held plan. Returns once its address is taken.
  task automatic present(bdn_tb_codec_job job, bdn_tb_verify_target target, output longint taken);
    int planned;
    planned = job.reads.size();
    job.reads.push_front(single(target.plane, target.row, target.col, 1, 0, 1'b0));
    while (job.reads.size() > planned || codec.ar_busy) @(posedge vif.clk);
    taken = codec.ar_txn.departure;
  endtask

  task automatic tile_counters(output bit [31:0] values[4]);
    for (int i = 0; i < 4; i++) apb.read(12'h150 + 12'(4 * i), values[i]);
  endtask

  function string added(bit [31:0] earlier[4], bit [31:0] later[4]);
    return $sformatf(
        "TILES_HIT +%0d, TILES_MERGED +%0d, TILES_MISSED +%0d, TILES_FAULTED +%0d",
        later[0] - earlier[0],
        later[1] - earlier[1],
        later[2] - earlier[2],
        later[3] - earlier[3]
    );
  endfunction

  // A read long after the verify read and the fill must be concealed at
  // lookup from the tile's mark
  task automatic late_read(bdn_tb_codec_job job, bdn_tb_verify_target target, string what);
    bit    [31:0] earlier[4];
    bit    [31:0] later  [4];
    string        counts;
    tile_counters(earlier);
    read_tile(job, target.plane, target.row, target.col);
    clocks(16);
    tile_counters(later);
    counts = added(earlier, later);
    $display("[tb] verify fill: %s: %s", what, counts);
    if (later[3] - earlier[3] != 1 || later[0] != earlier[0] || later[1] != earlier[1] ||
        later[2] != earlier[2])
      error($sformatf("%s: %s, the tile's mark should conceal it at lookup", what, counts));
  endtask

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
    release_txn(target.row_read);
    if (target.miss == null) begin
      error($sformatf("%s: no record read for the miss within %0d cycles", what, WAIT));
      return;
    end
    tile_counters(later);
    counts = added(earlier, later);
    $display("[tb] verify fill: %s read taken at cycle %0d with its header row held: %s", what,
             taken, counts);
    if (later[2] - earlier[2] != 1 || later[3] != earlier[3])
      error($sformatf(
            "%s: the read with the header row held added %s, a miss expected", what, counts));

    // Prefetch fill out before the miss data comes back
    start = cycle;
    while (target.fill == null && cycle - start < WAIT) @(posedge vif.clk);
    release_txn(target.miss);
    if (target.fill == null) begin
      error($sformatf(
            "%s: no prefetch fill within %0d cycles of the header row's release", what, WAIT));
      return;
    end

    // Miss decoded, verified and logged while the fill is held
    start = cycle;
    while (target.verify == null && cycle - start < WAIT) @(posedge vif.clk);
    if (target.verify == null) begin
      error($sformatf("%s: no verify read within %0d cycles of the miss data", what, WAIT));
      release_txn(target.fill);
      return;
    end
    while (in_flight(target.verify)) @(posedge vif.clk);
    verified = cycle;
    $display("[tb] verify fill: %s verify read ended at cycle %0d, fill issued at cycle %0d held",
             what, verified, target.fill.issued);
    expect_irq(2000, what);
    drain_log(what);
    cause_expected[target.cause]++;
    expect_read(12'h100 + 12'(4 * target.cause), 32'(cause_expected[target.cause]), $sformatf(
                "%s: FAULT_COUNT of cause %0d", what, target.cause));

    // One more read with the fill still held
    tile_counters(earlier);
    present(job, target, taken);
    clocks(16);
    tile_counters(later);
    $display("[tb] verify fill: %s read taken at cycle %0d with the fill held: %s", what, taken,
             added(earlier, later));

    // A read timed after the fill's last beat
    tile_counters(earlier);
    released = cycle;
    release_txn(target.fill);
    while (in_flight(target.fill)) @(posedge vif.clk);
    last_beat = cycle;
    clocks(offset);
    present(job, target, taken);
    while (collector.reads.size() > 0) @(posedge vif.clk);
    tile_counters(later);
    $display("[tb] verify fill: %s read taken at cycle %0d, %0d cycles after the fill's last beat",
             what, taken, taken - last_beat);
    $display("[tb] verify fill: %s offset %0d, fill held %0d cycles, %s", what, offset,
             released - target.fill.issued, added(earlier, later));
    expect_quiet(200, $sformatf("%s after the fill", what));

    // Long after the fill
    clocks(LATE_GAP);
    late_read(job, target, $sformatf("%s first late read", what));
    clocks(LATE_GAP);
    late_read(job, target, $sformatf("%s second late read", what));
    expect_quiet(300, $sformatf("%s after the late reads", what));
  endtask

  // Corrupt tiles of the job in raster order of each plane, from the
  // model's expected faults
  function void make_targets(bdn_tb_job_desc desc);
    targets.delete();
    for (int plane = 0; plane < 2; plane++)
    foreach (desc.faults[i]) begin
      bdn_tb_fault_t fault;
      fault = desc.faults[i];
      if (fault.plane != plane || (fault.cause != 2 && fault.cause != 3)) continue;
      for (int col = fault.col_low; col <= fault.col_high; col++) begin
        bdn_tb_verify_target        target;
        longint                     header_addr;
        bit                  [15:0] header;
        int                         at;
        target = new(plane, fault.row, col, fault.cause);
        header_addr = cfg.set_bases[desc.reference_set][plane] + longint'(fault.row) * 128 +
            longint'(col) * 2;
        header = {dram.read_byte(header_addr + 1), dram.read_byte(header_addr)};
        target.sectors = int'(header[4:2]);
        target.slot = slot_of(desc, plane, fault.row, col);
        target.header_row = cfg.set_bases[desc.reference_set][plane] + longint'(fault.row) * 128;
        at = targets.size();
        for (int k = 0; k < targets.size(); k++)
        if (targets[k].plane == plane && (targets[k].row > fault.row ||
                                          (targets[k].row == fault.row && targets[k].col > col))) begin
          at = k;
          break;
        end
        targets.insert(at, target);
      end
    end
  endfunction

  virtual function void check_record_reads(bdn_tb_verify_target target, string what);
    if (target.record_reads != 2)
      error($sformatf(
            "%s: %0d record reads of the header's length, the miss and the fill expected",
            what,
            target.record_reads
            ));
  endfunction

  task automatic run_verify_fill();
    bdn_tb_job_desc  desc;
    bdn_tb_codec_job job;
    int              held;
    int              offset;
    setup();
    foreach (cfg.jobs[k]) begin
      desc = cfg.jobs[k];
      make_targets(desc);
      if (targets.size() == 0) error($sformatf("job %0d has no tile that needs a verify read", k));
      watching = 1'b1;
      fork
        watch();
      join_none
      apb.write(12'h010, 32'h2);
      start_job(desc, 1'b1);
      job  = codec_job(desc.index);
      held = hold_reads(job);
      foreach (targets[i]) begin
        offset = offset_index < cfg.scenario_args.size() ? cfg.scenario_args[offset_index] : 16;
        offset_index++;
        run_target(desc, job, targets[i], offset);
      end

      // The whole frame, in which every target must be concealed again
      apb.write(12'h010, 32'hF);
      release_reads(job, held);
      finish_job(desc);
      watching = 1'b0;
      clocks(2);
      foreach (targets[i]) begin
        string what;
        what = $sformatf("job %0d %s", desc.index, targets[i].name());
        $display(
            "[tb] verify fill: %s: %0d record reads of the header's %0d sectors, %0d verify reads (cycles%s)",
            what, targets[i].record_reads, targets[i].sectors, targets[i].verify_reads,
            targets[i].verify_cycles);
        if (targets[i].verify_reads != 1)
          error($sformatf(
                "%s: %0d verify reads in the job (issued at cycles%s), one expected",
                what,
                targets[i].verify_reads,
                targets[i].verify_cycles
                ));
        check_record_reads(targets[i], what);
      end
    end
    for (int cause = 2; cause <= 3; cause++)
      expect_read(12'h100 + 12'(4 * cause), 32'(cause_expected[cause]), $sformatf(
                  "FAULT_COUNT of cause %0d at the end", cause));
    finish();
  endtask

  virtual task automatic run();
    if (cfg.scenario == "verify_fill") run_verify_fill();
    else super.run();
  endtask
endclass
