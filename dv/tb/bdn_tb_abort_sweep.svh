// Job start and abort timed to the cycle: abort_sweep and arm_first_cycle

class bdn_tb_abort_sweep extends bdn_tb_port_defects;
  localparam longint LIMIT = 40000;
  localparam longint FOREVER = 64'h7FFF_FFFF_FFFF;

  // Port monitor, sampled just after each edge, so its cycle is the one that
  // the next edge ends (the cycle numbers of the DRAM model's tick)
  longint              port_cycle;
  longint              irq_cycle;
  bit                  irq_watch;
  bit                  abort_watch;
  int                  abort_open;
  bdn_tb_job_desc      abort_desc;
  bdn_tb_txn           probe;
  longint              probe_presented;
  longint              probe_taken;
  longint              status_setup;
  longint              last_dram_aw;

  // Record write responses held back at the end of a job, the newest few
  // only, because the write engine keeps a record until its OKAY
  localparam int HELD = 4;
  bit                  holding;
  longint              hold_base     [2];
  bdn_tb_dram_txn      held          [$];
  bdn_tb_dram_txn      released      [$];

  int                  completed;
  longint              completion_gap;
  bit          [31:0]  irq_mask;

  // The next frame's first write and read, held at the switch, and the
  // outcome that the arm's landing gives them
  longint              arm_landed;
  bit                  judging;
  bit                  held_served;
  bdn_tb_txn           held_write;
  bdn_tb_txn           held_read;
  longint              held_write_taken;
  longint              held_read_taken;
  int                  held_write_resp;
  int                  held_read_resp;
  bit                  held_read_done;
  int                  at_completion;

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    irq_cycle = -1;
    irq_watch = 1'b0;
    abort_watch = 1'b0;
    abort_open = 0;
    probe = null;
    probe_presented = -1;
    probe_taken = -1;
    status_setup = -1;
    last_dram_aw = 0;
    holding = 1'b0;
    completed = 0;
    completion_gap = -1;
    arm_landed = -1;
    judging = 1'b0;
    held_write = null;
    held_read = null;
    at_completion = 0;
  endfunction

  function bit held_record(bdn_tb_dram_txn txn);
    foreach (hold_base[plane])
    if (txn.addr >= hold_base[plane] && txn.addr < hold_base[plane] + 512 * 16384) return 1'b1;
    return 1'b0;
  endfunction

  function bit was_released(bdn_tb_dram_txn txn);
    foreach (released[i]) if (released[i] == txn) return 1'b1;
    return 1'b0;
  endfunction

  task automatic watch_ports();
    forever begin
      @(posedge vif.clk);
      #2;
      port_cycle = cycle + 1;
      if (probe != null) begin
        if (probe.is_read ? codec.vif.arvalid : codec.vif.awvalid)
          if (probe_presented < 0) probe_presented = port_cycle;
        if (probe.is_read ? codec.vif.arvalid && codec.vif.arready :
            codec.vif.awvalid && codec.vif.awready)
          if (probe_taken < 0) probe_taken = port_cycle;
      end
      if (vif.psel && !vif.penable && vif.paddr == 12'h008 && status_setup < 0)
        status_setup = port_cycle;
      if (dram.vif.awvalid && dram.vif.awready) last_dram_aw = port_cycle;
      if (vif.psel && vif.penable && vif.pready && vif.pwrite && vif.paddr == 12'h004 &&
          vif.pwdata[0])
        arm_landed = port_cycle;
      if (held_write != null) watch_held();

      // abort_done raised while a DRAM access is still open
      if (irq_watch && vif.irq && irq_cycle < 0) begin
        irq_cycle = port_cycle;
        if (judging) judge(irq_cycle - 1);
        if (abort_watch) begin
          abort_open = echo_dram.open_accesses(abort_desc.read_timeout, abort_desc.write_timeout);
          echo_dram.quiet = 1'b1;
        end
      end

      if (holding) hold();
    end
  endtask

  // Every other write and read has ended when the held ones are taken, so
  // the first response after each handshake is its own
  function void watch_held();
    if (codec.vif.awvalid && codec.vif.awready && codec.aw_txn == held_write &&
        held_write_taken < 0)
      held_write_taken = port_cycle;
    else if (held_write_taken >= 0 && held_write_resp < 0 && codec.vif.bvalid && codec.vif.bready)
      held_write_resp = int'(codec.vif.bresp);
    if (held_read == null) return;
    if (codec.vif.arvalid && codec.vif.arready && codec.ar_txn == held_read && held_read_taken < 0)
      held_read_taken = port_cycle;
    else if (held_read_taken >= 0 && !held_read_done && codec.vif.rvalid && codec.vif.rready) begin
      held_read_resp = held_read_resp < 0 ? 0 : held_read_resp;
      held_read_resp |= int'(codec.vif.rresp);
      held_read_done = codec.vif.rlast;
    end
  endfunction

  // Called in the cycle after the completion, before the block can answer
  // the held accesses. An arm that landed later finds the block idle, so
  // both get SLVERR, and the read returns zeros and counts for no job.
  function void judge(longint completion);
    judging = 1'b0;
    held_served = arm_landed >= 0 && arm_landed <= completion;
    if (held_served) return;
    held_write.expect_resp = 2'b10;
    if (held_read == null) return;
    held_read.expect_resp = 2'b10;
    held_read.job = -1;
    foreach (held_read.expected[i]) held_read.expected[i] = '0;
    foreach (held_read.beat_resp[i]) held_read.beat_resp[i] = 2'b10;
  endfunction

  function void hold();
    foreach (dram.b_pending[i]) begin
      bit known;
      if (!held_record(dram.b_pending[i]) || was_released(dram.b_pending[i])) continue;
      known = 1'b0;
      foreach (held[k]) if (held[k] == dram.b_pending[i]) known = 1'b1;
      if (!known) held.push_back(dram.b_pending[i]);
    end
    while (held.size() > HELD) let_go(held.pop_front());
    foreach (held[k]) held[k].ready = FOREVER;
  endfunction

  function void let_go(bdn_tb_dram_txn txn);
    released.push_back(txn);
    txn.ready = cycle;
  endfunction

  function void stop_holding();
    holding = 1'b0;
    while (held.size() > 0) let_go(held.pop_front());
  endfunction

  // Waits until just after the edge that ends cycle c, so that a task that
  // starts an APB access now has its setup phase in cycle c + 1. The delay
  // keeps clear of the monitor, which samples 2 ps after the edge.
  task automatic wait_cycle(longint c);
    #3;
    while (cycle < c) begin
      @(posedge vif.clk);
      #3;
    end
  endtask

  function string cycles(longint value);
    return value < 0 ? "none" : $sformatf("%0d", value);
  endfunction

  // Job ends

  task automatic wait_jobs(int count, string what, output bit done);
    bit     [31:0] value;
    bit     [31:0] status;
    longint        start;
    start = cycle;
    done  = 1'b0;
    forever begin
      apb.read(12'h014, value);
      if (int'(value) >= count) break;
      if (cycle - start > LIMIT) begin
        apb.read(12'h008, status);
        error($sformatf(
              "%s did not complete within %0d cycles: STATUS %08h, JOB_COUNT %0d", what, LIMIT,
              status, value));
        return;
      end
      clocks(16);
    end
    if (int'(value) > count) error($sformatf("JOB_COUNT %0d, %0d expected", value, count));
    done = 1'b1;
  endtask

  // A job that hangs is aborted, so that the cases after it still run
  task automatic recover(bdn_tb_job_desc desc, output bit ended);
    bit     [31:0] value;
    longint        start;
    $display("[tb] job %0d aborted at cycle %0d to go on", desc.index, cycle);
    tolerated_tags.push_back(desc.reference_tag);
    tolerated_tags.push_back(desc.target_tag);
    apb.write(12'h010, 32'h4);
    apb.write(12'h00C, 32'hF);
    apb.write(12'h004, 32'h2);
    start = cycle;
    while (!vif.irq && cycle - start < LIMIT) clocks(4);
    apb.read(12'h00C, value);
    ended = value[2];
    if (!ended) begin
      error($sformatf("job %0d: no abort_done after the abort that ends it", desc.index));
      return;
    end
    apb.write(12'h00C, 32'hF);
    apb.write(12'h010, irq_mask);
    while (!codec.idle() && cycle - start < LIMIT) clocks(4);
    foreach (codec.jobs[i]) if (codec.jobs[i].index == desc.index) codec.jobs.delete(i);
    collector.jobs.delete(desc.index);
    while (!echo_dram.drained() && cycle - start < LIMIT) clocks(4);
    clocks(50);
  endtask

  task automatic close_job(bdn_tb_job_desc desc);
    bdn_tb_job_stats stats;
    trace.mark("done", desc.index, cycle);
    read_counters(desc.index);
    jobs_done++;
    completed++;
    stats = collector.job(desc.index);
    $display("[tb] job %0d done at cycle %0d", desc.index, cycle);
    stats.report();
    if (dram.compare(desc.expect_path, cfg.set_bases[desc.target_set], 10) != 0)
      error($sformatf("job %0d: DRAM image differs from the model", desc.index));
  endtask

  task automatic arm_job(bdn_tb_job_desc desc, output longint arm);
    for (int plane = 0; plane < 2; plane++)
      dram.watch(cfg.set_bases[desc.target_set][plane], cfg.set_bases[desc.target_set][2+plane],
                 desc.write_timeout);
    write_descriptor(desc);
    echo_dram.quiet = 1'b0;
    apb.write(12'h004, 32'h1);
    #1;
    arm = echo_dram.arm_cycle;
    trace.mark("arm", desc.index, arm);
  endtask

  task automatic release_codec(bdn_tb_codec_job job);
    codec.add_job(job);
    codec.released = job.index;
    void'(collector.job(job.index));
  endtask

  // Abort sweep

  // Each offset gets an aborted job and then a job that runs to the end. The
  // trace check takes every pair on its own, as after a reset.
  task automatic run_abort_sweep();
    bdn_tb_job_desc aborted;
    bdn_tb_job_desc next;
    int             first;
    int             last;
    bit             done;
    bit      [31:0] value;
    longint         arm;
    longint         aborted_at;
    longint         start;
    aborted = cfg.jobs[0];
    next = cfg.jobs[1];
    first = cfg.scenario_args.size() > 0 ? cfg.scenario_args[0] : 2;
    last = cfg.scenario_args.size() > 1 ? cfg.scenario_args[1] : 40;
    setup();
    irq_mask = 32'h4;
    apb.write(12'h010, irq_mask);
    fork
      watch_ports();
    join_none
    for (int offset = first; offset <= last; offset++) begin
      if (offset > first) begin
        clocks(1);
        trace.mark("restart", 0, cycle);
      end
      abort_desc  = aborted;
      irq_cycle   = -1;
      irq_watch   = 1'b1;
      abort_watch = 1'b1;
      abort_open  = 0;
      arm_job(aborted, arm);
      clocks(offset - 2);
      apb.write(12'h004, 32'h2);
      #1;
      aborted_at = echo_dram.abort_cycle;
      if (aborted_at - arm != longint'(offset))
        error($sformatf("abort at %0d cycles after the arm, %0d planned", aborted_at - arm, offset));

      start = cycle;
      while (irq_cycle < 0 && cycle - start < LIMIT) @(posedge vif.clk);
      apb.read(12'h00C, value);
      if (!value[2]) begin
        error($sformatf("offset %0d: no abort_done within %0d cycles, IRQ_STATUS %08h", offset,
                        LIMIT, value));
        break;
      end
      apb.write(12'h00C, value);
      $display(
          "[tb] offset %0d: arm at cycle %0d, abort at cycle %0d, abort_done at cycle %0d, %0d DRAM accesses open then",
          offset, arm, aborted_at, irq_cycle, abort_open);
      apb.read(12'h008, value);
      if (value[4:0] != 5'h0)
        error($sformatf("offset %0d: STATUS %08h after abort_done, idle expected", offset, value));
      abort_watch = 1'b0;
      irq_watch   = 1'b0;

      // The next job, armed as soon as the abort is done
      arm_job(next, arm);
      release_codec(make_job(next));
      wait_jobs(completed + 1, $sformatf("offset %0d: job armed after abort_done", offset), done);
      if (!done) begin
        recover(next, done);
        if (done) continue;
        break;
      end
      close_job(next);
      collector.jobs.delete(aborted.index);
    end
    job_offset = cfg.jobs.size() - completed;
    finish();
  endtask

  // Jobs started by the arm itself

  // A one-tile access presented in the cycle after the CTRL.arm access of
  // an idle block. It must be held through the bitmap clear and served.
  task automatic first_cycle(bdn_tb_job_desc desc, bit is_read);
    bdn_tb_codec_job        job;
    bdn_tb_burst_t          burst;
    bit              [31:0] value;
    bit              [31:0] expected;
    longint                 arm;
    longint                 start;
    bit                     done;
    string                  what;
    what = $sformatf("job %0d: write in the cycle after the arm", desc.index);
    if (is_read) what = $sformatf("job %0d: read in the cycle after the arm", desc.index);
    wait_status(32'hF, 32'h0, "idle");
    job = make_job(desc);
    burst = single(0, 0, 0, 1, 0, 1'b0);
    if (!is_read) begin
      if (job.writes[0].tiles > 1) begin
        job.writes[0].col++;
        job.writes[0].tiles--;
      end else void'(job.writes.pop_front());
    end
    probe = codec.make_txn(job, burst, is_read);
    probe.is_read = is_read;
    probe_presented = -1;
    probe_taken = -1;
    status_setup = -1;

    for (int plane = 0; plane < 2; plane++)
      dram.watch(cfg.set_bases[desc.target_set][plane], cfg.set_bases[desc.target_set][2+plane],
                 desc.write_timeout);
    write_descriptor(desc);
    apb.write(12'h004, 32'h1);
    present(job, burst, probe);
    apb.read(12'h008, value);
    arm = echo_dram.arm_cycle;
    trace.mark("arm", desc.index, arm);
    release_codec(job);

    expected = 32'h1 | 32'(desc.frame_parity) << 4;
    if (status_setup != arm + 1)
      error($sformatf("%s: STATUS read set up in cycle %s, arm at %0d", what, cycles(status_setup),
                      arm));
    if (value[4:0] != expected[4:0])
      error($sformatf(
            "%s: STATUS read with its setup phase in the cycle after the arm reads %08h, %08h expected",
            what, value, expected));

    start = cycle;
    while (probe_taken < 0 && cycle - start < LIMIT) @(posedge vif.clk);
    $display("[tb] %s: arm at cycle %0d, presented at cycle %s, taken at cycle %s", what, arm,
             cycles(probe_presented), cycles(probe_taken));
    if (probe_presented != arm + 1)
      error($sformatf("%s: presented in cycle %s, %0d planned", what, cycles(probe_presented),
                      arm + 1));
    if (probe_taken >= 0 && probe_taken - arm < 768)
      error($sformatf(
            "%s: taken %0d cycles after the arm, inside the 768 cycles of the bitmap clear", what,
            probe_taken - arm));
    probe = null;

    wait_jobs(completed + 1, what, done);
    if (done) close_job(desc);
    else recover(desc, done);

    // A count already reported is not reported again by the later checks
    apb.read(12'h02C, value);
    if (value != 32'(refused_writes))
      error($sformatf("%s: REFUSED_WRITES %0d, %0d expected", what, value, refused_writes));
    refused_writes = int'(value);
    apb.read(12'h028, value);
    if (value != 32'(illegal_reads))
      error($sformatf("%s: ILLEGAL_READS %0d, %0d expected", what, value, illegal_reads));
    illegal_reads = int'(value);
  endtask

  // The codec model takes over the burst as its current transfer
  function void present(bdn_tb_codec_job job, bdn_tb_burst_t burst, bdn_tb_txn txn);
    bit [31:0] addr;
    addr = codec.aperture(txn.is_read, job.depth10, job.parity, burst.plane, burst.row, burst.col);
    if (txn.is_read) begin
      codec.ar_txn = txn;
      codec.ar_busy = 1'b1;
      codec.vif.arid <= 6'(txn.id);
      codec.vif.araddr <= addr;
      codec.vif.arlen <= 8'(txn.beats - 1);
      codec.vif.arsize <= 3'd4;
      codec.vif.arburst <= 2'b01;
      codec.vif.arvalid <= 1'b1;
    end else begin
      codec.aw_txn = txn;
      codec.aw_busy = 1'b1;
      codec.w_queue.push_back(txn);
      codec.vif.awid <= 6'(txn.id);
      codec.vif.awaddr <= addr;
      codec.vif.awlen <= 8'(txn.beats - 1);
      codec.vif.awsize <= 3'd4;
      codec.vif.awburst <= 2'b01;
      codec.vif.awvalid <= 1'b1;
    end
  endfunction

  // Runs a job to its end with its record write responses held, then lets
  // them go, the last one alone, so that the job completes a known time
  // after that response. With arm_next set, the next job's first write and
  // read are held at the switch, and its CTRL.arm access is aimed at aim
  // cycles from the completion (0 is the completion cycle), as predicted by
  // the delay from the release to the completion of the job before.
  task automatic end_held(bdn_tb_job_desc desc, bdn_tb_job_desc upcoming, bit arm_next, int aim,
                          output bit done);
    bdn_tb_dram_txn last;
    longint         start;
    longint         release_cycle;
    longint         arm;
    longint         completion;
    longint         landing;
    string          outcome;
    string          what;
    what = $sformatf("job %0d", desc.index);
    if (arm_next)
      what = $sformatf("job %0d aimed at %0d from the completion of job %0d", upcoming.index,
                       aim, desc.index);
    done = 1'b0;
    hold_base[0] = cfg.set_bases[desc.target_set][2];
    hold_base[1] = cfg.set_bases[desc.target_set][3];
    released.delete();
    held.delete();
    holding = 1'b1;

    // Every write of the frame taken and every read ended
    start = cycle;
    while (!settled(desc.index, 1'b0)) begin
      if (cycle - start > LIMIT) begin
        error($sformatf("%s: writes and reads still busy after %0d cycles", what, LIMIT));
        stop_holding();
        return;
      end
      clocks(8);
    end
    if (held.size() == 0) begin
      error($sformatf("%s: no record write held", what));
      stop_holding();
      return;
    end
    last = held[held.size()-1];

    // The next frame's accesses stay presented, and nothing follows them
    // until the arm has landed
    if (arm_next) begin
      if (!codec.vif.awvalid || codec.vif.awready || !codec.aw_busy) begin
        error($sformatf("%s: no write of the next frame held at the end of the job", what));
        stop_holding();
        return;
      end
      held_write = codec.aw_txn;
      held_read  = null;
      if (codec.vif.arvalid && !codec.vif.arready && codec.ar_busy) held_read = codec.ar_txn;
      else error($sformatf("%s: no read of the next frame held at the end of the job", what));
      held_write_taken = -1;
      held_read_taken = -1;
      held_write_resp = -1;
      held_read_resp = -1;
      held_read_done = 1'b0;
      codec.paused = 1'b1;
      for (int plane = 0; plane < 2; plane++)
        dram.watch(cfg.set_bases[upcoming.target_set][plane],
                   cfg.set_bases[upcoming.target_set][2+plane], upcoming.write_timeout);
      write_descriptor(upcoming);
    end

    // The other records answered and their header lines written. Their
    // line writes go out some time after the responses, and the last
    // record's line write would queue behind one still open, which moves the
    // completion by a cycle or two, so the wait covers them as well.
    while (held.size() > 1) let_go(held.pop_front());
    start = cycle;
    while (!settled(desc.index, 1'b1) || cycle - start < 1000) begin
      if (cycle - start > LIMIT) begin
        error($sformatf("%s: responses still pending after %0d cycles", what, LIMIT));
        show_pending();
        stop_holding();
        return;
      end
      clocks(8);
    end

    apb.write(12'h00C, 32'hF);
    irq_cycle  = -1;
    irq_watch  = 1'b1;
    arm_landed = -1;
    judging    = arm_next;
    wait_cycle(cycle);
    release_cycle = cycle + 10;
    held.delete();
    holding = 1'b0;
    released.push_back(last);
    last.ready = release_cycle;
    if (arm_next) begin
      arm = release_cycle + completion_gap + longint'(aim);
      if (completion_gap < 0 || arm - 2 <= cycle) begin
        error($sformatf("%s: the arm cannot be placed", what));
      end else begin
        wait_cycle(arm - 2);
        apb.write(12'h004, 32'h1);
        #1;
        arm = echo_dram.arm_cycle;
        trace.mark("arm", upcoming.index, arm);
      end
    end

    start = cycle;
    while (irq_cycle < 0 && cycle - start < LIMIT) @(posedge vif.clk);
    irq_watch = 1'b0;
    judging   = 1'b0;
    if (irq_cycle < 0) begin
      error($sformatf("%s: no job_done within %0d cycles", what, LIMIT));
      codec.paused = 1'b0;
      return;
    end
    completion = irq_cycle - 1;
    completion_gap = completion - release_cycle;
    if (!arm_next)
      $display("[tb] %s: last record response released for cycle %0d, completion in cycle %0d",
               what, release_cycle, completion);

    if (arm_next) begin
      landing = arm - completion;
      outcome = "served";
      if (!held_served) outcome = "refused";
      $display(
          "[tb] %s: last record response released for cycle %0d, completion in cycle %0d, arm in cycle %0d (%0d from the completion), held write and read %s",
          what, release_cycle, completion, arm, landing, outcome);
      if (arm_landed != arm)
        error($sformatf("%s: port monitor saw the arm in cycle %s, the DRAM model in cycle %0d",
                        what, cycles(arm_landed), arm));
      if (held_served && landing == 0) at_completion++;

      // A refused tile is written again and the refused read repeated once
      // the arm has landed, so the job still completes
      if (!held_served) begin
        refused_writes++;
        if (held_read != null) illegal_reads++;
        foreach (codec.jobs[i]) begin
          if (codec.jobs[i].index != upcoming.index) continue;
          codec.jobs[i].writes.push_front(
              single(held_write.plane, held_write.row, held_write.col, held_write.tiles, 0, 1'b0));
          if (held_read != null)
            codec.jobs[i].reads.push_front(
                single(held_read.plane, held_read.row, held_read.col, held_read.tiles, 0, 1'b0));
        end
      end
      codec.paused = 1'b0;
    end

    wait_jobs(completed + 1, what, done);
    if (done) close_job(desc);
    apb.write(12'h00C, 32'hF);
    if (arm_next) check_held(what, completion, landing);
  endtask

  // Outcome of the held write and read against the arm's landing, and the
  // refusal counters
  task automatic check_held(string what, longint completion, longint landing);
    bit     [31:0] value;
    longint        start;
    int            expected;
    string         outcome;
    start = cycle;
    while ((held_write_resp < 0 || (held_read != null && !held_read_done)) && cycle - start < LIMIT)
      clocks(4);
    expected = 0;
    outcome  = "OKAY";
    if (!held_served) begin
      expected = 2;
      outcome  = "SLVERR";
    end
    $display("[tb] %s: held write taken in cycle %s, held read taken in cycle %s", what,
             cycles(held_write_taken), cycles(held_read_taken));
    if (held_write_resp != expected)
      error($sformatf(
            "%s: arm landed %0d cycles from the completion, held write answered %s, %s expected",
            what, landing, held_write_resp < 0 ? "never" : $sformatf("%0d", held_write_resp),
            outcome));
    if (held_read != null && (held_read_resp != expected || !held_read_done))
      error($sformatf(
            "%s: arm landed %0d cycles from the completion, held read answered %s, %s expected",
            what, landing, held_read_done ? $sformatf("%0d", held_read_resp) : "never", outcome));
    if (held_served) begin
      if (held_write_taken - completion < 768)
        error($sformatf("%s: held write taken in cycle %s, inside the bitmap clear after cycle %0d",
                        what, cycles(held_write_taken), completion));
      if (held_read != null && held_read_taken - completion < 768)
        error($sformatf("%s: held read taken in cycle %s, inside the bitmap clear after cycle %0d",
                        what, cycles(held_read_taken), completion));
    end
    held_write = null;
    held_read  = null;

    // A count already reported is not reported again by the later checks
    clocks(16);
    apb.read(12'h02C, value);
    if (value != 32'(refused_writes))
      error($sformatf("%s: REFUSED_WRITES %0d, %0d expected", what, value, refused_writes));
    refused_writes = int'(value);
    apb.read(12'h028, value);
    if (value != 32'(illegal_reads))
      error($sformatf("%s: ILLEGAL_READS %0d, %0d expected", what, value, illegal_reads));
    illegal_reads = int'(value);
  endtask

  function void show_pending();
    $display("[tb] %0d write addresses without data, %0d DRAM reads open, last AW in cycle %0d",
             dram.aw_queue.size(), dram.outstanding_reads, last_dram_aw);
    foreach (dram.b_pending[i])
    $display("[tb] response pending: id %0d at %010h issued in cycle %0d, due %0d%s",
             dram.b_pending[i].id, dram.b_pending[i].addr, dram.b_pending[i].issued,
             dram.b_pending[i].ready, was_released(dram.b_pending[i]) ? ", let go" : "");
  endfunction

  // The job's codec writes all answered, no read open in DRAM, no write
  // address for 800 cycles and, with only_held, no response pending but the
  // held ones
  function bit settled(int index, bit only_held);
    if (codec.jobs.size() > 0 && codec.jobs[0].index == index) return 1'b0;
    if (dram.aw_queue.size() > 0 || dram.outstanding_reads > 0) return 1'b0;
    if (port_cycle - last_dram_aw < 800) return 1'b0;
    if (only_held)
      foreach (dram.b_pending[i])
      if (!held_record(dram.b_pending[i]) || was_released(dram.b_pending[i])) return 1'b0;
    return 1'b1;
  endfunction

  // Jobs 0 and 1 take a write and a read in the cycle after the arm. Job 2
  // measures how long after its last record response a job completes. Each
  // later job but the last arms the job after it at -1, 0 and +1 cycles
  // from its predicted completion, then at 0 until an arm has landed in the
  // completion cycle, so that the case cannot pass without that landing.
  task automatic run_arm_first_cycle();
    bit        done;
    int        aim;
    int        aims     [3] = '{-1, 0, 1};
    int        attempts;
    bit [31:0] value;
    setup();
    irq_mask = 32'h1;
    apb.write(12'h010, irq_mask);
    fork
      watch_ports();
    join_none
    first_cycle(cfg.jobs[0], 1'b0);
    first_cycle(cfg.jobs[1], 1'b1);

    codec.switch_at_once = 1'b1;
    start_job(cfg.jobs[2], 1'b1);
    end_held(cfg.jobs[2], cfg.jobs[3], 1'b0, 0, done);
    if (!done) recover(cfg.jobs[2], done);
    start_job(cfg.jobs[3], 1'b1);
    attempts = 0;
    for (int k = 3; k + 1 < cfg.jobs.size(); k++) begin
      aim = attempts < 3 || at_completion > 0 ? aims[attempts%3] : 0;
      attempts++;
      release_codec(make_job(cfg.jobs[k+1]));
      end_held(cfg.jobs[k], cfg.jobs[k+1], 1'b1, aim, done);
      codec.paused = 1'b0;
      if (!done) begin
        recover(cfg.jobs[k], done);
        done = 1'b0;
        break;
      end
    end
    if (done) begin
      wait_jobs(completed + 1, $sformatf("job %0d", cfg.jobs.size() - 1), done);
      if (done) close_job(cfg.jobs[cfg.jobs.size()-1]);
      else recover(cfg.jobs[cfg.jobs.size()-1], done);
    end
    $display("[tb] %0d of %0d arms landed in the completion cycle", at_completion, attempts);
    if (at_completion == 0)
      error($sformatf(
            "no CTRL.arm access landed in the completion cycle in %0d attempts, so the case did not test that landing",
            attempts));
    apb.read(12'h02C, value);
    if (value != 32'(refused_writes))
      error($sformatf("REFUSED_WRITES %0d, %0d expected", value, refused_writes));
    job_offset = cfg.jobs.size() - completed;
    finish();
  endtask

  virtual task automatic run();
    case (cfg.scenario)
      "abort_sweep": run_abort_sweep();
      "arm_first_cycle": run_arm_first_cycle();
      default: super.run();
    endcase
  endtask
endclass
