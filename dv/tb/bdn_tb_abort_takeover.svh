// Abort around a job take-over: abort_takeover

class bdn_tb_abort_takeover extends bdn_tb_abort_sweep;
  // Header line write responses of the first job held at its end. The
  // writes that wait behind the newest one go out when it is released and
  // are answered at the fixed DRAM latency, so its release sets the
  // completion cycle.
  bit             header_holding;
  longint         header_base            [2];
  bdn_tb_dram_txn last_header;
  longint         last_response;

  // Record read answered after its read timeout, still open at DRAM across
  // the abort
  longint         late_addr;
  longint         late_issued;
  bdn_tb_dram_txn late_read;

  // The interrupt shows job_done (IRQ_MASK 0x1) until the mask write after
  // the abort and abort_done (0x4) after it
  bit             watch_done;
  bit             watch_abort;
  longint         mask_cycle;
  longint         done_seen;
  longint         abort_seen;

  // Calibration, from the round in which the completion is seen before the
  // abort is placed
  longint         release_to_completion;
  longint         response_to_completion;
  int             counted_at_zero;

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    header_holding = 1'b0;
    last_header = null;
    last_response = -1;
    late_addr = -1;
    late_issued = -1;
    late_read = null;
    watch_done = 1'b0;
    watch_abort = 1'b0;
    mask_cycle = -1;
    done_seen = -1;
    abort_seen = -1;
    release_to_completion = -1;
    response_to_completion = -1;
    counted_at_zero = -1;
  endfunction

  function bit header_write(bdn_tb_dram_txn txn);
    foreach (header_base[plane])
    if (txn.addr >= header_base[plane] && txn.addr < header_base[plane] + 512 * 128) return 1'b1;
    return 1'b0;
  endfunction

  function void hold_headers();
    foreach (dram.b_pending[i]) begin
      bit known;
      if (!header_write(dram.b_pending[i]) || was_released(dram.b_pending[i])) continue;
      known = 1'b0;
      foreach (held[k]) if (held[k] == dram.b_pending[i]) known = 1'b1;
      if (!known) held.push_back(dram.b_pending[i]);
    end
    while (held.size() > HELD) let_go(held.pop_front());
    foreach (held[k]) held[k].ready = FOREVER;
  endfunction

  task automatic watch_takeover();
    longint now_port;
    forever begin
      @(posedge vif.clk);
      #2;
      now_port = cycle + 1;
      if (header_holding) hold_headers();
      if (late_addr >= 0 && dram.vif.arvalid && dram.vif.arready &&
          longint'(dram.vif.araddr) == late_addr)
        late_issued = now_port;
      if (dram.vif.bvalid && dram.vif.bready) last_response = now_port;

      // The new mask is in force from the cycle after its access phase
      if (vif.psel && vif.penable && vif.pready && vif.pwrite && vif.paddr == 12'h010)
        mask_cycle = now_port;
      if (watch_done && vif.irq && done_seen < 0 && (mask_cycle < 0 || now_port <= mask_cycle))
        done_seen = now_port;

      // One cycle of margin after the mask takes effect, in case irq is
      // registered behind it
      if (watch_abort && mask_cycle >= 0 && now_port >= mask_cycle + 2 && vif.irq &&
          abort_seen < 0) begin
        abort_seen = now_port;
        abort_open = echo_dram.open_accesses(abort_desc.read_timeout, abort_desc.write_timeout);
        echo_dram.quiet = 1'b1;
      end
    end
  endtask

  function bdn_tb_dram_txn find_late();
    foreach (dram.r_pending[i]) if (dram.r_pending[i].addr == late_addr) return dram.r_pending[i];
    return null;
  endfunction

  // The first job's writes all answered, no DRAM access open but the late
  // record read and the held header lines, no write address for 800 cycles
  // and the late read past its timeout
  function bit quiet_but_held(bdn_tb_job_desc desc);
    if (codec.jobs.size() > 0 && codec.jobs[0].index == desc.index) return 1'b0;
    if (dram.aw_queue.size() > 0) return 1'b0;
    foreach (dram.r_pending[i]) if (dram.r_pending[i].addr != late_addr) return 1'b0;
    if (port_cycle - last_dram_aw < 800) return 1'b0;
    if (late_addr >= 0 && (late_issued < 0 || cycle - late_issued < longint'(desc.read_timeout) + 200))
      return 1'b0;
    foreach (dram.b_pending[i])
    if (!header_write(dram.b_pending[i]) || was_released(dram.b_pending[i])) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_quiet(bdn_tb_job_desc desc, int least, string what, output bit ok);
    longint start;
    start = cycle;
    ok = 1'b0;
    while (!quiet_but_held(
        desc
    ) || cycle - start < longint'(least)) begin
      if (cycle - start > LIMIT) begin
        error($sformatf("%s: DRAM still busy after %0d cycles", what, LIMIT));
        show_pending();
        return;
      end
      clocks(8);
    end
    ok = 1'b1;
  endtask

  // Fault records read from the log, each one expected
  task automatic drain_log(string what);
    bit [31:0] entry;
    forever begin
      apb.read(12'h018, entry);
      if (!entry[31]) break;
      faults++;
      cause_records[entry[27:24]]++;
      if (match_fault(entry)) continue;
      error($sformatf(
            "%s: fault logged: plane %0d row %0d col %0d tag %0d cause %0d recovered %0d",
            what,
            entry[15],
            entry[14:6],
            entry[5:0],
            entry[23:16],
            entry[27:24],
            entry[28]
            ));
    end
  endtask

  task automatic expect_value(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    apb.read(addr, value);
    if ((value & mask) != (expected & mask))
      error($sformatf(
            "%s: %03h reads %08h, %08h expected under mask %08h", what, addr, value, expected, mask
            ));
  endtask

  function bit [31:0] tags(bdn_tb_job_desc desc);
    return 32'(desc.reference_tag) << 8 | 32'(desc.target_tag);
  endfunction

  // In one round the first job runs, the second is armed behind it with its
  // first write and read held, and CTRL.abort lands offset cycles from the
  // first job's completion. With calibrate set, the abort is placed after
  // the completion has been seen, and the round measures the delays to the
  // completion from the release and from the last DRAM write response.
  task automatic takeover_round(int offset, bit calibrate, output bit done);
    bdn_tb_job_desc        first;
    bdn_tb_job_desc        second;
    bdn_tb_job_desc        third;
    bit             [31:0] value;
    bit             [31:0] status;
    bit                    ok;
    bit                    counted;
    longint                arm;
    longint                start;
    longint                release_cycle;
    longint                target;
    longint                aborted;
    longint                completion;
    longint                predicted;
    longint                final_response;
    longint                armed_until;
    longint                landed;
    int                    reads_open;
    int                    writes_open;
    string                 what;
    first  = cfg.jobs[0];
    second = cfg.jobs[1];
    third  = cfg.jobs[2];
    what   = $sformatf("offset %0d", offset);
    done   = 1'b0;

    // First job on an idle block, the second one queued behind it in the codec
    foreach (first.faults[i]) expected_faults.push_back(first.faults[i]);
    header_base[0] = cfg.set_bases[first.target_set][0];
    header_base[1] = cfg.set_bases[first.target_set][1];
    held.delete();
    released.delete();
    last_header = null;
    late_issued = -1;
    header_holding = 1'b1;
    codec.switch_at_once = 1'b1;
    arm_job(first, arm);
    release_codec(make_job(first));
    release_codec(make_job(second));

    wait_quiet(first, 0, what, ok);
    if (!ok) begin
      header_holding = 1'b0;
      stop_holding();
      return;
    end
    if (held.size() == 0) error($sformatf("%s: no header line write held", what));
    late_read = find_late();
    if (late_addr >= 0 && late_read == null)
      error($sformatf("%s: record read of %010h not open at the end of the job", what, late_addr));

    // The next frame's first write and read wait at the switch
    if (!codec.vif.awvalid || codec.vif.awready || !codec.aw_busy)
      error($sformatf("%s: no write of the next frame held at the end of the job", what));
    if (!codec.vif.arvalid || codec.vif.arready || !codec.ar_busy)
      error($sformatf("%s: no read of the next frame held at the end of the job", what));
    held_write = codec.aw_busy ? codec.aw_txn : null;
    held_read = codec.ar_busy ? codec.ar_txn : null;
    held_write_taken = -1;
    held_read_taken = -1;
    held_write_resp = -1;
    held_read_resp = -1;
    held_read_done = 1'b0;
    codec.paused = 1'b1;

    drain_log(what);
    foreach (expected_faults[i])
      if (expected_faults[i].tag == first.reference_tag)
        error($sformatf("%s: no read timeout record for the late record read", what));
    apb.write(12'h00C, 32'hF);

    // Second job armed behind the first, then every held header line but
    // the newest answered
    arm_job(second, arm);
    do begin
      while (held.size() > 1) let_go(held.pop_front());
      wait_quiet(first, 100, what, ok);
    end while (ok && held.size() > 1);
    if (!ok || held.size() != 1) begin
      error($sformatf("%s: the last header line write cannot be singled out", what));
      header_holding = 1'b0;
      stop_holding();
      return;
    end
    expect_value(12'h008, 32'h1F, 32'h7 | 32'(first.frame_parity) << 4, {
                 what, ": STATUS before the release"});
    expect_value(12'h014, 32'hFFFF_FFFF, 32'(completed), {what, ": JOB_COUNT before the release"});

    apb.write(12'h010, 32'h1);
    apb.write(12'h00C, 32'hF);
    mask_cycle  = -1;
    done_seen   = -1;
    abort_seen  = -1;
    abort_open  = 0;
    abort_desc  = second;
    watch_done  = 1'b1;
    watch_abort = 1'b1;

    // Release of the last header line response and the abort
    wait_cycle(cycle);
    header_holding = 1'b0;
    last_header = held.pop_front();
    released.push_back(last_header);
    if (calibrate) begin
      release_cycle = cycle + 10;
      last_header.ready = release_cycle;
      start = cycle;
      while (done_seen < 0 && cycle - start < LIMIT) @(posedge vif.clk);
      if (done_seen < 0) begin
        error($sformatf("%s: no job_done within %0d cycles of the release", what, LIMIT));
        return;
      end
      target = done_seen - 1 + longint'(offset);
      if (target - 2 < cycle) begin
        error($sformatf("%s: the abort cannot be placed after the completion was seen", what));
        return;
      end
    end else begin
      target = cycle + 20 + release_to_completion;
      release_cycle = target - longint'(offset) - release_to_completion;
      last_header.ready = release_cycle;
    end
    wait_cycle(target - 2);
    apb.write(12'h004, 32'h2);
    #1;
    aborted = echo_dram.abort_cycle;
    final_response = last_response;

    // The held accesses are refused from now on, the read with zeros
    if (held_write != null) held_write.expect_resp = 2'b10;
    if (held_read != null) begin
      held_read.expect_resp = 2'b10;
      held_read.job = -1;
      foreach (held_read.expected[i]) held_read.expected[i] = '0;
      foreach (held_read.beat_resp[i]) held_read.beat_resp[i] = 2'b10;
    end
    refused_writes++;
    illegal_reads++;

    // The late record read is answered a little after the abort, which must
    // come before its tracker can be given out again
    reads_open  = 0;
    writes_open = dram.b_pending.size() + dram.aw_queue.size() + (dram.b_busy ? 1 : 0);
    foreach (dram.r_pending[i]) if (dram.r_pending[i] != late_read) reads_open++;
    if (late_read != null) begin
      if (aborted + 40 > late_issued + 2 * longint'(first.read_timeout) - 100)
        error($sformatf(
              "%s: record read issued in cycle %0d cannot be answered inside its tracker's hold",
              what,
              late_issued
              ));
      late_read.ready = aborted + 40;
    end

    apb.write(12'h010, 32'h4);
    apb.read(12'h008, status);
    armed_until = -1;
    if (status[1]) begin
      error($sformatf("%s: STATUS %08h after the abort, armed clear expected", what, status));
      value = status;
      start = cycle;
      while (value[1] && cycle - start < LIMIT) apb.read(12'h008, value);
      armed_until = cycle;
    end
    if (!status[3]) begin
      apb.read(12'h00C, value);
      if (!value[2])
        error($sformatf(
              "%s: STATUS %08h after the abort with IRQ_STATUS %08h, aborting expected",
              what,
              status,
              value
              ));
    end

    start = cycle;
    while (abort_seen < 0 && cycle - start < LIMIT) @(posedge vif.clk);
    watch_done  = 1'b0;
    watch_abort = 1'b0;
    if (abort_seen < 0) begin
      error($sformatf("%s: no abort_done within %0d cycles", what, LIMIT));
      return;
    end

    // Where the abort landed, against the completion seen or, when the
    // abort came first, against the one that the first job's last DRAM
    // write response predicts
    completion = done_seen >= 0 ? done_seen - 1 : -1;
    if (calibrate) begin
      release_to_completion  = completion - release_cycle;
      response_to_completion = completion - final_response;
    end
    predicted = final_response + response_to_completion;
    if (predicted != release_cycle + release_to_completion)
      error($sformatf(
            "%s: last DRAM write response in cycle %0d, %0d cycles after the release, %0d expected",
            what,
            final_response,
            final_response - release_cycle,
            release_to_completion - response_to_completion
            ));
    if (completion >= 0 && completion != predicted)
      error($sformatf(
            "%s: completion in cycle %0d, %0d cycles after the last DRAM write response, %0d expected",
            what,
            completion,
            completion - final_response,
            response_to_completion
            ));
    landed = aborted - (completion >= 0 ? completion : predicted);
    $display(
        "[tb] %s: release in cycle %0d, last DRAM write response in cycle %0d, completion in cycle %s (%0d predicted), CTRL.abort in cycle %0d (%0d from the completion), STATUS.armed clear from cycle %s, abort_done seen in cycle %0d",
        what, release_cycle, final_response, cycles(completion), predicted, aborted, landed,
        armed_until < 0 ? "before the first read" : $sformatf("%0d", armed_until), abort_seen);
    $display(
        "[tb] %s: at the abort %0d DRAM reads open besides the late record read (%s), %0d DRAM writes open",
        what, reads_open, late_read != null ? "open" : "none", writes_open);
    if (landed != longint'(offset))
      error($sformatf("%s: CTRL.abort landed %0d cycles from the completion", what, landed));

    // Outcome. An abort after the completion finds the second job started,
    // one before it ends the first job and drops the second. In the
    // completion cycle itself either is accepted, if consistent.
    counted = completion >= 0 && completion <= aborted;
    if (completion > aborted)
      error($sformatf(
            "%s: job %0d completed in cycle %0d, after the abort in cycle %0d",
            what,
            first.index,
            completion,
            aborted
            ));
    if (offset > 0 && !counted)
      error($sformatf("%s: job %0d did not complete before the abort", what, first.index));
    if (offset == 0) begin
      counted_at_zero = int'(counted);
      $display("[tb] %s: job %0d %s in the cycle of the abort", what, first.index,
               counted ? "completed" : "did not complete");
    end

    apb.read(12'h00C, value);
    if (!value[2]) error($sformatf("%s: IRQ_STATUS %08h at abort_done", what, value));
    if (value[0] != counted)
      error($sformatf("%s: IRQ_STATUS %08h, job_done %0d expected", what, value, counted));
    apb.write(12'h00C, value);
    expect_value(12'h008, 32'h1F, 32'h0, {what, ": STATUS after abort_done"});
    expect_value(12'h014, 32'hFFFF_FFFF, 32'(completed + int'(counted)), {
                 what, ": JOB_COUNT after abort_done"});
    apb.read(12'h0C8, value);
    if (value != tags(first) && value != tags(second))
      error($sformatf("%s: active TAGS %08h after abort_done", what, value));
    else if (offset > 0 && value != tags(second))
      error(
          $sformatf(
          "%s: active TAGS %08h after abort_done, job %0d never started", what, value, second.index
          ));
    else if (!counted && value != tags(first))
      error($sformatf(
            "%s: active TAGS %08h after abort_done, job %0d started", what, value, second.index));

    // The first job's image is whole whether it completed or not, because
    // every write of it was answered before the abort
    if (dram.compare(first.expect_path, cfg.set_bases[first.target_set], 10) != 0)
      error($sformatf("%s: job %0d DRAM image differs from the model", what, first.index));
    if (counted) begin
      trace.mark("done", first.index, completion);
      jobs_done++;
      completed++;
    end

    // Held write and read refused
    start = cycle;
    while ((held_write_resp < 0 || (held_read != null && !held_read_done)) && cycle - start < LIMIT)
      clocks(4);
    $display("[tb] %s: held write taken in cycle %s, held read taken in cycle %s", what, cycles(
             held_write_taken), cycles(held_read_taken));
    if (held_write_resp != 2)
      error($sformatf(
            "%s: held write answered %s, SLVERR expected",
            what,
            held_write_resp < 0 ? "never" : $sformatf(
                "%0d", held_write_resp
            )
            ));
    if (held_read != null && (held_read_resp != 2 || !held_read_done))
      error($sformatf(
            "%s: held read answered %s, SLVERR expected",
            what,
            held_read_done ? $sformatf(
                "%0d", held_read_resp
            ) : "never"
            ));
    held_write = null;
    held_read  = null;
    foreach (codec.jobs[i]) if (codec.jobs[i].index == second.index) codec.jobs.delete(i);
    codec.paused = 1'b0;
    clocks(16);
    expect_value(12'h02C, 32'hFFFF_FFFF, 32'(refused_writes), {what, ": REFUSED_WRITES"});
    expect_value(12'h028, 32'hFFFF_FFFF, 32'(illegal_reads), {what, ": ILLEGAL_READS"});
    drain_log(what);

    // Every response the DRAM model still holds is taken before the next arm
    start = cycle;
    while (!echo_dram.drained() && cycle - start < LIMIT) clocks(4);
    if (!echo_dram.drained()) error($sformatf("%s: DRAM responses never taken", what));
    clocks(50);
    collector.jobs.delete(first.index);
    collector.jobs.delete(second.index);

    // A third job armed after abort_done runs to the end
    foreach (third.faults[i]) expected_faults.push_back(third.faults[i]);
    arm_job(third, arm);
    release_codec(make_job(third));
    wait_jobs(completed + 1, $sformatf("%s: job armed after abort_done", what), done);
    if (!done) begin
      recover(third, done);
      done = 1'b0;
      return;
    end
    close_job(third);
    collector.jobs.delete(third.index);
  endtask

  // The last offset goes first, because its abort is placed after the
  // completion has been seen and so calibrates the others
  task automatic run_abort_takeover();
    int first;
    int last;
    bit done;
    first = cfg.scenario_args.size() > 0 ? cfg.scenario_args[0] : -2;
    last  = cfg.scenario_args.size() > 1 ? cfg.scenario_args[1] : 4;
    foreach (cfg.dram_rules[i])
      if (cfg.dram_rules[i].kind == "R") late_addr = cfg.dram_rules[i].addr;
    setup();
    irq_mask = 32'h4;
    apb.write(12'h010, irq_mask);
    fork
      watch_ports();
      watch_takeover();
    join_none
    if (last < 3) error($sformatf("last offset %0d, at least 3 needed to calibrate", last));
    takeover_round(last, 1'b1, done);
    for (int offset = first; offset < last && done; offset++) begin
      clocks(1);
      trace.mark("restart", 0, cycle);
      takeover_round(offset, 1'b0, done);
    end
    if (counted_at_zero >= 0)
      $display(
          "[tb] abort in the completion cycle: job %0d %s",
          cfg.jobs[0].index,
          counted_at_zero != 0 ? "counted" : "not counted"
      );
    job_offset = cfg.jobs.size() - completed;
    finish();
  endtask

  virtual task automatic run();
    case (cfg.scenario)
      "abort_takeover": run_abort_takeover();
      default: super.run();
    endcase
  endtask
endclass
