// Codec reads timed against the last beat of their tile's prefetch fill

// Set for one cycle when a target's read was taken in the cover window, for
// bdn_tb_cover_fill_end
bit fill_end_window_read = 1'b0;

class bdn_tb_fill_end_target;
  int             job;
  int             plane;
  int             row;
  int             col;
  longint         offset;
  longint         slot;
  bdn_tb_dram_txn fill;
  bdn_tb_txn      read;
  bit             active;
  bit             done;
  longint         held;
  longint         release_at;
  longint         present_at;
  longint         last_beat;
  longint         taken;

  function new(int job, int plane, int row, int col, int offset, longint slot);
    this.job = job;
    this.plane = plane;
    this.row = row;
    this.col = col;
    this.offset = longint'(offset);
    this.slot = slot;
    fill = null;
    read = null;
    active = 1'b0;
    done = 1'b0;
    held = -1;
    release_at = -1;
    present_at = -1;
    last_beat = -1;
    taken = -1;
  endfunction

  function string name();
    return $sformatf("job %0d tile %0d/%0d/%0d", job, plane, row, col);
  endfunction
endclass

// One target at a time: the DRAM model holds the last beat of each target's
// fill, and once every earlier beat is taken the codec's whole-tile read and
// that last beat are released so that the AR handshake lands offset cycles
// after the last beat (before it when negative). A negative offset is timed
// from the actual AR handshake and a positive one from the actual last beat,
// so a stall on one side moves the measured offset, which is printed.
class bdn_tb_fill_end;
  // Measured offsets that count for the cover point
  localparam longint WINDOW_FIRST = 0;
  localparam longint WINDOW_LAST = 8;
  // Idle cycles between the return of one target's read and the next target
  localparam longint GAP = 32;
  // A second record read of a target tile this soon after its codec read is
  // a miss that should have merged or hit
  localparam longint WATCH = 3000;
  localparam longint STALL = 40000;

  virtual bdn_tb_axi_if #(32, 6, 128) codec_vif;
  virtual bdn_tb_axi_if #(40, 6, 128) dram_vif;
  bdn_tb_case                         cfg;
  bdn_tb_codec                        codec;
  bdn_tb_dram                         dram;
  bdn_tb_fill_end_target              targets       [$];
  bdn_tb_fill_end_target              current;
  longint                             now;
  longint                             next_free;
  longint                             progress;
  int                                 progress_job;
  int                                 open_job;
  longint                             merged_before;
  int                                 errors;

  function new(bdn_tb_case cfg, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, bdn_tb_codec codec, bdn_tb_dram dram);
    this.cfg = cfg;
    this.codec_vif = codec_vif;
    this.dram_vif = dram_vif;
    this.codec = codec;
    this.dram = dram;
    current = null;
    next_free = 0;
    progress = 0;
    progress_job = -1;
    open_job = -1;
    merged_before = 0;
    errors = 0;
    foreach (cfg.jobs[j]) begin
      bdn_tb_job_desc desc;
      desc = cfg.jobs[j];
      foreach (desc.fill_end_targets[i]) begin
        bdn_tb_fill_end_target target;
        int                    entry  [4];
        longint                slot;
        entry = desc.fill_end_targets[i];
        slot = cfg.set_bases[desc.reference_set][2+entry[0]] + longint'(entry[1]) * 16384 +
            longint'(entry[2]) * 256;
        target = new(desc.index, entry[0], entry[1], entry[2], entry[3], slot);
        targets.push_back(target);
      end
    end
  endfunction

  static function bit wanted(bdn_tb_case cfg);
    foreach (cfg.jobs[j])
    if (cfg.jobs[j].fill_end_targets.size() > 0 || cfg.jobs[j].min_merged > 0) return 1'b1;
    return 1'b0;
  endfunction

  function void error(string text);
    errors++;
    $display("[tb] ERROR fill end: %s", text);
  endfunction

  function bit finished(int job);
    foreach (targets[i]) if (targets[i].job == job && !targets[i].done) return 1'b0;
    return 1'b1;
  endfunction

  function bit early_waiting(int job);
    foreach (targets[i])
    if (targets[i].job == job && !targets[i].done && targets[i].offset < 0) return 1'b1;
    return 1'b0;
  endfunction

  // The job's own reads wait for its targets when the case asks for quiet
  function bit quiet(int job);
    return job < cfg.jobs.size() && cfg.jobs[job].fill_end_quiet && !finished(job);
  endfunction

  // Called from the DRAM model at each read address. The first record read
  // of a target tile in its job is the prefetch fill, since the codec has
  // not asked for the tile yet.
  function void dram_read(bdn_tb_dram_txn txn);
    foreach (targets[i]) begin
      bdn_tb_fill_end_target target;
      target = targets[i];
      if (target.slot != txn.addr) continue;
      if (target.fill == null) begin
        target.fill = txn;
        progress = now;
        return;
      end
      if (!target.done || now <= target.taken + WATCH)
        error($sformatf(
              "%s record read again at cycle %0d (id %0d), its fill was issued at cycle %0d and its codec read taken at cycle %0d",
              target.name(),
              now,
              txn.id,
              target.fill.issued,
              target.taken
              ));
    end
  endfunction

  // The last beat of a target's fill waits for its release
  function bit holds(bdn_tb_dram_txn txn);
    foreach (targets[i]) begin
      bdn_tb_fill_end_target target;
      target = targets[i];
      if (target.fill != txn || target.done || txn.beats_done < txn.len) continue;
      if (target.held < 0) target.held = now;
      return !(target.active && target.release_at >= 0 && now >= target.release_at);
    end
    return 1'b0;
  endfunction

  // A released last beat goes ahead of other due beats
  function bit released(bdn_tb_dram_txn txn);
    return current != null && current.fill == txn && txn.beats_done == txn.len &&
        current.release_at >= 0 && now >= current.release_at;
  endfunction

  // The codec's read of the active target, once it is due
  function bit due(int job, output bdn_tb_burst_t burst);
    if (current == null || current.job != job || current.read != null) return 1'b0;
    if (current.present_at < 0 || now < current.present_at) return 1'b0;
    burst.plane = current.plane;
    burst.row = current.row;
    burst.col = current.col;
    burst.tiles = 1;
    burst.wait_before = 0;
    burst.wait_idle = 1'b0;
    burst.strobe_tile = -1;
    burst.alternate = 1'b0;
    burst.wait_writes = 1'b0;
    burst.repair = 1'b0;
    return 1'b1;
  endfunction

  function void presented(bdn_tb_txn txn);
    current.read = txn;
  endfunction

  // Called on every rising edge ahead of the codec and DRAM models
  function void tick(longint cycle);
    bdn_tb_codec_job job;
    now = cycle;
    job = codec.current();
    fill_end_window_read = 1'b0;

    // Handshakes of the edge
    if (codec_vif.arvalid && codec_vif.arready && job != null) open_job = job.index;
    if (current != null) begin
      if (dram_vif.rvalid && dram_vif.rready && dram.r_current == current.fill &&
          current.fill.beats_done == current.fill.len)
        current.last_beat = now;
      if (codec_vif.arvalid && codec_vif.arready && current.read != null &&
          codec.ar_txn == current.read)
        current.taken = now;
    end

    if (current != null) begin
      if (current.offset < 0 && current.taken >= 0 && current.release_at < 0)
        current.release_at = current.taken - current.offset - 1;
      if (current.offset > 0 && current.last_beat >= 0 && current.present_at < 0)
        current.present_at = current.last_beat + current.offset - 1;
      if (current.taken >= 0 && current.last_beat >= 0 &&
          current.read.received == current.read.beats) begin
        longint measured;
        measured = current.taken - current.last_beat;
        if (measured >= WINDOW_FIRST && measured <= WINDOW_LAST) fill_end_window_read = 1'b1;
        $display(
            "[tb] fill end: %s offset %0d, read taken at cycle %0d, %0d cycles from the last fill beat at cycle %0d (held %0d cycles)",
            current.name(), current.offset, current.taken, measured, current.last_beat,
            current.last_beat - current.held);
        current.done = 1'b1;
        current.active = 1'b0;
        current = null;
        next_free = now + GAP;
        progress = now;
      end
    end

    // Next target of the codec's job, the one whose fill has waited longest
    // on its last beat. The aperture holds every burst while it clears the
    // bitmap at job start, so a read timed after the beat waits until the
    // port has taken a read of the job, and one timed before it goes first.
    if (current == null && now >= next_free && job != null) begin
      bit early;
      early = open_job != job.index && early_waiting(job.index);
      foreach (targets[i]) begin
        bdn_tb_fill_end_target target;
        target = targets[i];
        if (target.job != job.index || target.done || target.fill == null || target.held < 0)
          continue;
        if (early && target.offset >= 0) continue;
        if (current == null || target.held < current.held) current = target;
      end
      if (current != null) begin
        current.active = 1'b1;
        progress = now;
        if (current.offset < 0) current.present_at = now;
        else begin
          current.release_at = now;
          if (current.offset == 0) current.present_at = now;
        end
      end
    end

    // Targets of the running job that never see their fill
    if (job != null && job.index != progress_job) begin
      progress_job = job.index;
      progress = now;
    end
    if (job != null && !finished(job.index) && now - progress > STALL) begin
      foreach (targets[i]) begin
        if (targets[i].job != job.index || targets[i].done) continue;
        error($sformatf("%s: no fill or no read after %0d cycles", targets[i].name(), STALL));
        targets[i].done   = 1'b1;
        targets[i].active = 1'b0;
      end
      current = null;
    end
  endfunction

  // Measured offsets of the job, and its merged tiles from TILES_MERGED
  task automatic finish_job(bdn_tb_job_desc desc, bdn_tb_apb apb);
    bit     [31:0] value;
    longint        merged;
    string         offsets;
    int            in_window;
    offsets   = "";
    in_window = 0;
    foreach (targets[i]) begin
      if (targets[i].job != desc.index) continue;
      if (targets[i].taken < 0 || targets[i].last_beat < 0)
        error($sformatf("%s has no timed read", targets[i].name()));
      else begin
        longint measured;
        measured = targets[i].taken - targets[i].last_beat;
        offsets  = {offsets, $sformatf(" %0d", measured)};
        if (measured >= WINDOW_FIRST && measured <= WINDOW_LAST) in_window++;
      end
    end
    apb.read(12'h154, value);
    merged = longint'(value) - merged_before;
    merged_before = longint'(value);
    if (offsets != "")
      $display(
          "[tb] fill end: job %0d offsets hit:%s (%0d of them %0d to %0d cycles after the last beat)",
          desc.index,
          offsets,
          in_window,
          WINDOW_FIRST,
          WINDOW_LAST
      );
    $display("[tb] fill end: job %0d TILES_MERGED grew by %0d", desc.index, merged);
    if (merged < longint'(desc.min_merged))
      error($sformatf(
            "job %0d: TILES_MERGED grew by %0d, at least %0d expected",
            desc.index,
            merged,
            desc.min_merged
            ));
  endtask
endclass
