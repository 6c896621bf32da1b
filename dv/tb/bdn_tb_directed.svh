// Directed top-level scenarios

// DRAM model that can send a read response a second time, and that checks
// the accesses still open when an abort ends. An echo rule (kind E) names a
// read by address and access count. With latency 0 its response goes out
// again once the next read of the same ID is presented and before it is
// accepted, which is when a reused tracker has not yet issued its read. With
// a latency it goes out that much later, at a time when no read of that ID
// is outstanding, and reads are held while it is sent.
//
// The fetch engine may not give the tracker another read for the rest of
// the job, so an echo that has waited ECHO_WAIT cycles for its AR is sent
// the late way instead. Otherwise it would hold up the echoes behind it.
// One DRAM write as the abort check sees it
class bdn_tb_dram_write;
  longint         addr;
  int             len;
  longint         presented;
  longint         issued;
  longint         answered;
  longint         abort_cycle;
  bit             okay;
  bit             after_abort;
  bit     [127:0] data        [$];
  bit     [ 15:0] strb        [$];

  function new();
    answered = -1;
    okay = 1'b0;
  endfunction

  function bit repeats(bdn_tb_dram_write earlier);
    if (earlier.okay && earlier.answered <= presented) return 1'b0;
    if (earlier.len != len || earlier.data.size() != data.size()) return 1'b0;
    foreach (data[i]) if (earlier.data[i] != data[i] || earlier.strb[i] != strb[i]) return 1'b0;
    return 1'b1;
  endfunction
endclass

class bdn_tb_dram_echo extends bdn_tb_dram;
  localparam longint ECHO_WAIT = 1000;

  bdn_tb_dram_txn echo;
  bit             echo_wait_ar;
  longint         echo_wait_since;
  bit             echo_in_flight;
  bit             echo_holds_ar;
  longint         echo_due;
  bdn_tb_dram_txn echo_queue             [$];
  int             echo_latency           [$];
  bit             ar_allow;
  int             echoes_sent;
  int             echoes_before_ar;
  int             echoes_moved;
  bit             quiet;
  int             late_accesses;
  bit             ar_was_valid;
  bit             aw_was_valid;

  // Abort window, from the CTRL.abort access to the next arm. The block
  // drops an arm written while the abort runs, so a test that writes one
  // sets keep_window to leave the window open across it.
  virtual bdn_tb_apb_if apb_vif;
  longint         abort_cycle;
  bit             keep_window;
  longint         arm_cycle;
  longint         aw_since;
  bdn_tb_dram_write write_open[$];
  bdn_tb_wbeat_t  write_beats[$];
  bdn_tb_dram_write newest_write[longint];

  // Counter figures by buffer
  longint         reference_headers      [$];
  longint         reference_data         [$];
  longint         sectors_written;
  longint         sectors_read;
  longint         record_reads;
  longint         header_reads;

  function new(virtual bdn_tb_axi_if #(40, 6, 128) vif, longint seed);
    super.new(vif, seed);
    echo_wait_ar = 1'b0;
    echo_in_flight = 1'b0;
    echo_holds_ar = 1'b0;
    echo_due = -1;
    ar_allow = 1'b0;
    echoes_sent = 0;
    echoes_before_ar = 0;
    echoes_moved = 0;
    quiet = 1'b0;
    late_accesses = 0;
    abort_cycle = -1;
    keep_window = 1'b0;
    arm_cycle = -1;
    aw_since = 0;
    ar_was_valid = 1'b0;
    aw_was_valid = 1'b0;
    sectors_written = 0;
    sectors_read = 0;
    record_reads = 0;
    header_reads = 0;
  endfunction

  function bit in_buffers(ref longint bases[$], input longint addr, longint span);
    foreach (bases[i]) if (addr >= bases[i] && addr < bases[i] + span) return 1'b1;
    return 1'b0;
  endfunction

  // One echo at a time, the others wait their turn
  function void arm_echo(bdn_tb_dram_txn done);
    foreach (rules[i]) begin
      bdn_tb_dram_txn copy;
      if (rules[i].kind != "E" || rules[i].addr != done.addr) continue;
      if (rules[i].nth != 0 && rules[i].nth != read_bursts_at[done.addr]) continue;
      copy = new();
      copy.id = done.id;
      copy.addr = done.addr;
      copy.len = done.len;
      copy.beats_done = 0;
      copy.resp = done.resp;
      copy.issued = now;
      echo_queue.push_back(copy);
      echo_latency.push_back(rules[i].latency);
      rules.delete(i);
      break;
    end
    start_echo();
  endfunction

  function void start_echo();
    if (echo_in_flight || echo_wait_ar || echo_due >= 0 || echo_queue.size() == 0) return;
    echo = echo_queue.pop_front();
    if (echo_latency[0] > 0) begin
      echo_due = now + longint'(echo_latency[0]);
    end else begin
      echo_wait_ar = 1'b1;
      echo_wait_since = now;
    end
    void'(echo_latency.pop_front());
  endfunction

  virtual function void tick(longint cycle);
    bit r_done;
    bdn_tb_dram_txn done;
    now = cycle;

    // Accesses after an abort has ended
    if (quiet && ((vif.arvalid && vif.arready) || (vif.awvalid && vif.awready))) begin
      late_accesses++;
      error($sformatf(
            "%s at cycle %0d after abort_done", vif.arvalid && vif.arready ? "AR" : "AW", now));
    end

    // Only a request whose valid was already up in the cycle of the
    // CTRL.abort access may complete its handshake. A new read or a write
    // retry presented later fails.
    watch_ctrl();
    if (abort_cycle >= 0 && now > abort_cycle && vif.arvalid && !ar_was_valid)
      error($sformatf(
            "AR %010h presented at cycle %0d, %0d cycles after the CTRL.abort access",
            vif.araddr,
            now,
            now - abort_cycle
            ));
    watch_writes();
    ar_was_valid = vif.arvalid && !vif.arready;
    aw_was_valid = vif.awvalid && !vif.awready;

    // Figures for the counter registers
    if (vif.awvalid && vif.awready && is_record_slot(longint'(vif.awaddr)))
      sectors_written += (longint'(vif.awlen) + 1) / 2;
    if (vif.arvalid && vif.arready) begin
      if (in_buffers(reference_data, longint'(vif.araddr), 512 * 16384)) begin
        record_reads++;
        sectors_read += (longint'(vif.arlen) + 1) / 2;
      end else if (in_buffers(reference_headers, longint'(vif.araddr), 512 * 128)) begin
        header_reads++;
      end
    end

    r_done = vif.rvalid && vif.rready && vif.rlast;
    done   = r_current;
    if (r_done && done == echo) begin
      echo_in_flight = 1'b0;
      echo_holds_ar  = 1'b0;
    end

    // An AR of the echo's ID waits until the echo has gone out
    if (echo_wait_ar && vif.arvalid && !vif.arready) begin
      if (int'(vif.arid) == echo.id) begin
        echo.ready = now;
        r_pending.push_front(echo);
        echo_wait_ar   = 1'b0;
        echo_in_flight = 1'b1;
        echo_holds_ar  = 1'b1;
        echoes_sent++;
        echoes_before_ar++;
        $display("[tb] dram: response of id %0d at %010h sent again at cycle %0d, AR %010h held",
                 echo.id, echo.addr, now, vif.araddr);
      end else begin
        ar_allow = 1'b1;
      end
    end
    if (vif.arvalid && vif.arready) ar_allow = 1'b0;

    // No AR of the echo's ID in time
    if (echo_wait_ar && now - echo_wait_since >= ECHO_WAIT) begin
      echo_wait_ar = 1'b0;
      ar_allow = 1'b0;
      echo_due = now;
      echoes_moved++;
      $display(
          "[tb] dram: no AR of id %0d within %0d cycles, its echo goes out when the id is idle",
          echo.id, ECHO_WAIT);
    end

    super.tick(cycle);

    // The echo is not a read of the block's, so it leaves the count alone
    if (r_done && done == echo) begin
      outstanding_reads++;
      start_echo();
    end
    if (r_done && done != null && done != echo) arm_echo(done);
    if (echo_due >= 0 && now >= echo_due && !id_busy(echo.id)) begin
      echo.ready = now;
      r_pending.push_front(echo);
      echo_due = -1;
      echo_in_flight = 1'b1;
      echo_holds_ar = 1'b1;
      echoes_sent++;
      $display(
          "[tb] dram: response of id %0d at %010h sent again at cycle %0d, no read of that id outstanding",
          echo.id, echo.addr, now);
    end
    if (echo_wait_ar && !ar_allow) vif.arready <= 1'b0;
    if (echo_holds_ar) vif.arready <= 1'b0;
    injected_r_beat <= r_busy && r_current == echo;
  endfunction

  // CTRL writes seen at the APB port: an abort opens the window, an arm
  // closes it
  function void watch_ctrl();
    if (apb_vif == null) return;
    if (!(apb_vif.psel && apb_vif.penable && apb_vif.pready && apb_vif.pwrite &&
          apb_vif.paddr == 12'h004 && apb_vif.pstrb[0]))
      return;
    if (apb_vif.pwdata[1]) begin
      abort_cycle = now;
      $display("[tb] dram: CTRL.abort access at cycle %0d", now);
    end else if (apb_vif.pwdata[0] && !keep_window) begin
      abort_cycle = -1;
      arm_cycle = now;
    end
  endfunction

  // A write is a retry when it repeats the address, length, data and strobes
  // of the newest earlier write of its address and that write had no OKAY
  // in time before the repeat was presented
  function void watch_writes();
    bdn_tb_dram_write write;
    if (vif.bvalid && vif.bready && b_current != null && newest_write.exists(b_current.addr))
      if (newest_write[b_current.addr].issued == b_current.issued) begin
        write = newest_write[b_current.addr];
        write.answered = now;
        write.okay = b_current.resp == 2'b00 &&
            (write_timeout == 0 || now - write.issued < longint'(write_timeout));
      end
    if (vif.awvalid && !aw_was_valid) aw_since = now;
    if (vif.awvalid && vif.awready) begin
      write = new();
      write.addr = longint'(vif.awaddr);
      write.len = int'(vif.awlen);
      write.presented = aw_since;
      write.issued = now;
      write.after_abort = abort_cycle >= 0 && aw_since > abort_cycle;
      write.abort_cycle = abort_cycle;
      write_open.push_back(write);
    end
    if (vif.wvalid && vif.wready) begin
      bdn_tb_wbeat_t beat;
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      beat.last = vif.wlast;
      write_beats.push_back(beat);
    end
    while (write_open.size() > 0 && write_beats.size() > 0) begin
      bdn_tb_wbeat_t beat;
      write = write_open[0];
      beat  = write_beats.pop_front();
      write.data.push_back(beat.data);
      write.strb.push_back(beat.strb);
      if (write.data.size() == write.len + 1) begin
        void'(write_open.pop_front());
        if (newest_write.exists(write.addr) && write.repeats(newest_write[write.addr])) begin
          if (write.after_abort)
            error($sformatf(
                  "AW %010h presented at cycle %0d, %0d cycles after the CTRL.abort access, retries the write presented at cycle %0d",
                  write.addr,
                  write.presented,
                  write.presented - write.abort_cycle,
                  newest_write[write.addr].presented
                  ));
          else if (write.abort_cycle >= 0)
            $display("[tb] dram: retry of %010h presented at cycle %0d, up at the abort", write.addr,
                     write.presented);
        end
        newest_write[write.addr] = write;
      end
    end
  endfunction

  function bit echo_idle();
    return !echo_wait_ar && !echo_in_flight && echo_due < 0 && echo_queue.size() == 0;
  endfunction

  function bit id_busy(int id);
    foreach (r_pending[i]) if (r_pending[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  // Every access must have ended by the time an abort is done: a read with
  // its last beat or its timeout, a write with its response or its timeout
  function int open_accesses(int read_timeout, int write_timeout);
    int open;
    open = 0;
    foreach (r_pending[i]) begin
      if (r_pending[i] == echo) continue;
      if (now - r_pending[i].issued < longint'(read_timeout)) begin
        open++;
        error($sformatf(
              "read id %0d at %010h issued at cycle %0d still open at abort_done (cycle %0d)",
              r_pending[i].id,
              r_pending[i].addr,
              r_pending[i].issued,
              now
              ));
      end
    end
    foreach (b_pending[i]) begin
      if (now - b_pending[i].issued < longint'(write_timeout)) begin
        open++;
        error($sformatf(
              "write id %0d at %010h issued at cycle %0d still open at abort_done (cycle %0d)",
              b_pending[i].id,
              b_pending[i].addr,
              b_pending[i].issued,
              now
              ));
      end
    end
    if (aw_queue.size() > 0) begin
      open++;
      error($sformatf(
            "write id %0d at %010h still has data to send at abort_done",
            aw_queue[0].id,
            aw_queue[0].addr
            ));
    end
    return open;
  endfunction

  function bit drained();
    return r_pending.size() == 0 && b_pending.size() == 0 && aw_queue.size() == 0 && !b_busy &&
        !r_busy;
  endfunction
endclass

class bdn_tb_directed extends bdn_tb_env;
  bdn_tb_dram_echo echo_dram;
  int              cause_records        [16];
  int              tolerated_tags       [ $];
  int              tolerated;
  bit              abort_pending;
  // CTRL value of the abort write, with the arm bit set to write both at once
  bit       [31:0] abort_ctrl;
  int              abort_reads_needed;
  longint          abort_retry_addr;
  bit              abort_done_seen;
  bit              log_held;
  bit              overflow_seen;
  int              refused_writes;
  // Record slots of the aborted job's tiles that need a verify read
  longint          verify_slots[string];

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    echo_dram = new(dram_vif, seed * 3 + 3);
    echo_dram.apb_vif = apb_vif;
    echo_dram.latency_min = cfg.latency_min;
    echo_dram.latency_max = cfg.latency_max;
    echo_dram.awready_pct = cfg.ready_pct[0];
    echo_dram.wready_pct = cfg.ready_pct[1];
    echo_dram.arready_pct = cfg.ready_pct[2];
    dram = echo_dram;
    foreach (cause_records[i]) cause_records[i] = 0;
    tolerated = 0;
    abort_pending = 1'b0;
    abort_ctrl = 32'h2;
    abort_reads_needed = 0;
    abort_retry_addr = -1;
    abort_done_seen = 1'b0;
    log_held = cfg.scenario == "backlog";
    overflow_seen = 1'b0;
    refused_writes = 0;
  endfunction

  function bit tolerated_tag(int tag);
    foreach (tolerated_tags[i]) if (tolerated_tags[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Firmware-style handler: read IRQ_STATUS, drain FAULT_LOG, clear what
  // was seen. With log_held the log is left to fill until the end.
  virtual task automatic service_irq();
    bit [31:0] status;
    bit [31:0] entry;
    if (!vif.irq || log_held) return;
    apb.read(12'h00C, status);
    if (status[3]) overflow_seen = 1'b1;
    if (status[1] || status[3]) begin
      forever begin
        apb.read(12'h018, entry);
        if (!entry[31]) break;
        faults++;
        cause_records[entry[27:24]]++;
        if (match_fault(entry)) continue;
        if (late_write_fault(entry)) continue;
        verify_cause(entry);
        if (tolerated_tag(int'(entry[23:16]))) begin
          tolerated++;
          $display(
              "[tb] fault logged around the abort: plane %0d row %0d col %0d tag %0d cause %0d",
              entry[15], entry[14:6], entry[5:0], entry[23:16], entry[27:24]);
          continue;
        end
        if (int'(entry[27:24]) == allowed_cause) begin
          allowed_faults++;
          continue;
        end
        error($sformatf(
              "fault logged: plane %0d row %0d col %0d tag %0d cause %0d recovered %0d",
              entry[15],
              entry[14:6],
              entry[5:0],
              entry[23:16],
              entry[27:24],
              entry[28]
              ));
      end
    end
    if (status[2]) begin
      if (!abort_pending) error("abort_done raised without an abort");
      abort_done_seen = 1'b1;
    end
    apb.write(12'h00C, status);
  endtask

  // A tile of an aborted job whose verify read was never issued is logged
  // with the length cause
  function void verify_cause(bit [31:0] entry);
    string  key;
    longint slot;
    key = $sformatf("%0d/%0d/%0d/%0d", entry[23:16], entry[15], entry[14:6], entry[5:0]);
    if (!verify_slots.exists(key)) return;
    slot = verify_slots[key];
    if (dram.read_bursts_at.exists(slot) && dram.read_bursts_at[slot] >= 2) begin
      if (int'(entry[27:24]) != 2 && int'(entry[27:24]) != 3)
        error($sformatf(
              "tile %s logged with cause %0d after its verify read, 2 or 3 expected",
              key,
              entry[27:24]
              ));
    end else if (int'(entry[27:24]) != 2) begin
      error($sformatf(
            "tile %s logged with cause %0d, but its verify read was never issued", key, entry[27:24]
            ));
    end else begin
      $display("[tb] tile %s logged with the length cause, its verify read not issued", key);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  function bit [127:0] conceal_beat(bdn_tb_job_desc desc, int plane);
    bit [127:0] data;
    data = '0;
    if (desc.depth10) begin
      for (int j = 0; j < 8; j++) data[16*j+:16] = 16'(desc.conceal[plane==0?0 : 1+j%2] << 6);
    end else begin
      for (int j = 0; j < 16; j++) data[8*j+:8] = 8'(desc.conceal[plane==0?0 : 1+j%2]);
    end
    return data;
  endfunction

  // Abort

  // The retry of a write is issued and not yet answered
  function bit retry_pending(longint addr);
    if (!dram.write_bursts_at.exists(addr) || dram.write_bursts_at[addr] < 2) return 1'b0;
    foreach (dram.b_pending[i]) if (dram.b_pending[i].addr == addr) return 1'b1;
    return dram.b_busy && dram.b_current != null && dram.b_current.addr == addr;
  endfunction

  // Every read that a rule names has been issued
  function bit rules_issued();
    foreach (cfg.dram_rules[i]) begin
      if (cfg.dram_rules[i].kind != "R") continue;
      if (!dram.read_bursts_at.exists(cfg.dram_rules[i].addr)) return 1'b0;
      if (dram.read_bursts_at[cfg.dram_rules[i].addr] < cfg.dram_rules[i].nth) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_trigger(int reads, bit retry, longint retry_addr);
    longint start;
    start = cycle;
    forever begin
      if (vif.irq) service_irq();
      if (reads < 0 ? rules_issued() : dram.outstanding_reads >= reads && (!retry || (dram.write_bursts_at.exists(
              retry_addr
          ) && dram.write_bursts_at[retry_addr] >= 2)))
        break;
      @(posedge vif.clk);
    end
    $display(
        "[tb] abort trigger at cycle %0d after %0d cycles: %0d DRAM reads outstanding (%0d asked), %0d writes awaiting a response",
        cycle, cycle - start, dram.outstanding_reads, reads, dram.b_pending.size());
  endtask

  task automatic abort_job(bdn_tb_job_desc desc);
    bit     [31:0] value;
    int            per_tile;
    longint        abort_cycle;

    // No read is left half presented, so every read is either queued before
    // the abort or refused after it. A write still presented may go either
    // way.
    codec.paused = 1'b1;
    while (codec.ar_busy) @(posedge vif.clk);
    if (codec.aw_busy) codec.aw_txn.resp_any = 1'b1;
    foreach (codec.jobs[i]) begin
      if (codec.jobs[i].index != desc.index) continue;
      codec.jobs[i].writes.delete();
      codec.jobs[i].reads.delete();
    end
    per_tile = desc.depth10 ? 16 : 8;
    foreach (collector.reads[i]) begin
      bdn_tb_txn txn;
      txn = collector.reads[i];
      txn.lenient = 1'b1;
      for (int b = 0; b < txn.beats; b++) txn.concealed.push_back(conceal_beat(desc, txn.plane));
    end
    foreach (collector.writes[i]) collector.writes[i].resp_any = 1'b1;
    tolerated_tags.push_back(desc.reference_tag);
    tolerated_tags.push_back(desc.target_tag);
    foreach (expected_faults[i]) begin
      bdn_tb_fault_t fault;
      fault = expected_faults[i];
      if (fault.tag != desc.reference_tag || fault.cause != 3) continue;
      for (int col = fault.col_low; col <= fault.col_high; col++)
      verify_slots[$sformatf("%0d/%0d/%0d/%0d", fault.tag, fault.plane, fault.row, col)] =
          cfg.set_bases[desc.reference_set][2+fault.plane] + longint'(fault.row) * 16384 +
          longint'(col) * 256;
    end
    for (int i = expected_faults.size() - 1; i >= 0; i--)
      if (tolerated_tag(expected_faults[i].tag)) expected_faults.delete(i);

    $display(
        "[tb] abort at cycle %0d: %0d codec reads and %0d writes outstanding, %0d DRAM reads, %0d DRAM writes",
        cycle, collector.reads.size(), collector.writes.size(), dram.outstanding_reads,
        dram.b_pending.size() + dram.aw_queue.size());
    if (abort_reads_needed > 0 && dram.outstanding_reads < abort_reads_needed)
      error($sformatf(
            "%0d DRAM reads outstanding at the abort, %0d planned",
            dram.outstanding_reads,
            abort_reads_needed
            ));
    if (abort_retry_addr >= 0 && !retry_pending(abort_retry_addr))
      error($sformatf("no write retry of %010h pending at the abort", abort_retry_addr));
    abort_pending = 1'b1;
    abort_done_seen = 1'b0;
    abort_cycle = cycle;
    apb.write(12'h004, abort_ctrl);
    while (!abort_done_seen) begin
      service_irq();
      if (!abort_done_seen) clocks(4);
    end
    $display("[tb] abort_done seen at cycle %0d, %0d cycles after the abort", cycle,
             cycle - abort_cycle);
    abort_retry_addr   = -1;
    abort_reads_needed = 0;
    void'(echo_dram.open_accesses(desc.read_timeout, desc.write_timeout));
    echo_dram.quiet = 1'b1;
    apb.read(12'h008, value);
    if (value[4:0] != 5'h0) error($sformatf("STATUS %08h after abort_done, idle expected", value));

    // New bursts are refused
    while (codec.aw_busy || codec.w_queue.size() > 0) @(posedge vif.clk);
    codec.probe(desc.depth10, desc.frame_parity);
    illegal_reads++;
    refused_writes++;
    while (!codec.idle()) @(posedge vif.clk);
    abort_pending = 1'b0;

    // Every response the DRAM model still holds must be taken
    while (!echo_dram.drained()) @(posedge vif.clk);
    clocks(50);
    echo_dram.quiet = 1'b0;
    codec.paused = 1'b0;
    apb.read(12'h014, value);
    $display("[tb] JOB_COUNT %0d after the abort", value);
  endtask

  task automatic run_abort();
    bit             [31:0] value;
    int                    abort_index;
    int                    reads;
    bit                    retry;
    longint                retry_addr;
    bdn_tb_job_desc        desc;
    abort_index = cfg.scenario_args.size() > 0 ? cfg.scenario_args[0] : 0;
    reads = cfg.scenario_args.size() > 1 ? cfg.scenario_args[1] : 0;
    retry = 1'b0;
    retry_addr = 0;
    foreach (cfg.dram_rules[i])
      if (cfg.dram_rules[i].kind == "W" && cfg.dram_rules[i].nth == 1 && cfg.dram_rules[i].resp != 0) begin
        retry = 1'b1;
        retry_addr = cfg.dram_rules[i].addr;
      end
    setup();
    foreach (cfg.jobs[k]) begin
      desc = cfg.jobs[k];
      start_job(desc, 1'b1);
      if (k == abort_index) begin
        wait_trigger(reads, retry, retry_addr);
        if (cfg.scenario_args.size() > 2) clocks(cfg.scenario_args[2]);
        abort_reads_needed = reads;
        abort_retry_addr   = retry ? retry_addr : -1;
        abort_job(desc);
        apb.read(12'h014, value);
        job_offset = k + 1 - int'(value);
        collector.jobs.delete(desc.index);
        continue;
      end
      finish_job(desc);
    end
    finish();
  endtask

  // Abort while one job drains and the next is armed in the shadow. The
  // armed job is dropped with the abort, and the job after it runs.
  task automatic run_abort_switch();
    bit [31:0] status;
    bit [31:0] value;
    bdn_tb_job_desc first;
    bdn_tb_job_desc armed;
    first = cfg.jobs[0];
    armed = cfg.jobs[1];
    setup();
    start_job(first, 1'b1);
    forever begin
      service_irq();
      apb.read(12'h008, status);
      if (status[2]) break;
    end
    write_descriptor(armed);
    apb.write(12'h004, 32'h1);
    if (cfg.scenario_args.size() > 0) clocks(cfg.scenario_args[0]);
    apb.read(12'h008, status);
    $display("[tb] abort during the switch, STATUS %08h", status);
    abort_job(first);
    tolerated_tags.push_back(armed.reference_tag);
    tolerated_tags.push_back(armed.target_tag);
    apb.read(12'h014, value);
    for (int k = 2; k < cfg.jobs.size(); k++) begin
      job_offset = k - int'(value);
      start_job(cfg.jobs[k], 1'b1);
      finish_job(cfg.jobs[k]);
      value++;
    end
    finish();
  endtask

  // Registers

  task automatic expect_read(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    apb.read(addr, value);
    if (value != expected)
      error($sformatf("%s: %03h reads %08h, %08h expected", what, addr, value, expected));
  endtask

  task automatic refused(bit write, bit [11:0] addr);
    bit [31:0] unused;
    bit        slverr;
    apb.access(write, addr, 32'hFFFF_FFFF, 4'hF, unused, slverr);
    if (!slverr)
      error($sformatf("%s of %03h completed without PSLVERR", write ? "write" : "read", addr));
  endtask

  task automatic run_registers();
    bit [31:0] value;
    bit [31:0] unused;
    bit        slverr;
    bit [11:0] read_only[$];
    bit [11:0] unmapped [$];

    // Reset values
    expect_read(12'h000, 32'hBDF0_0001, "reset");
    for (int offset = 'h008; offset <= 'h028; offset += 4)
      if (offset != 'h018) expect_read(12'(offset), 0, "reset");
    expect_read(12'h018, 0, "empty fault log");
    for (int offset = 'h040; offset <= 'h07C; offset += 4)
      if (offset != 'h05C) expect_read(12'(offset), 0, "reset");
    for (int offset = 'h0C0; offset <= 'h0FC; offset += 4)
      if (offset != 'h0DC) expect_read(12'(offset), 0, "reset");
    if (cfg.scenario_args.size() > 0 && cfg.scenario_args[0] != 0) begin
      expect_read(12'h02C, 0, "reset");
      for (int offset = 'h104; offset <= 'h130; offset += 4) expect_read(12'(offset), 0, "reset");
      for (int offset = 'h140; offset <= 'h15C; offset += 4) expect_read(12'(offset), 0, "reset");
    end

    // Read-only and write-only registers, unmapped offsets
    read_only = '{
        12'h000,
        12'h008,
        12'h014,
        12'h018,
        12'h01C,
        12'h020,
        12'h024,
        12'h028,
        12'h0C0,
        12'h0C4,
        12'h0D0,
        12'h0FC
    };
    foreach (read_only[i]) refused(1'b1, read_only[i]);
    refused(1'b0, 12'h004);
    unmapped = '{
        12'h030,
        12'h03C,
        12'h05C,
        12'h080,
        12'h0BC,
        12'h100,
        12'h134,
        12'h13C,
        12'h160,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      refused(1'b0, unmapped[i]);
      refused(1'b1, unmapped[i]);
    end
    expect_read(12'h000, 32'hBDF0_0001, "after refused writes");
    expect_read(12'h008, 0, "after refused writes");
    expect_read(12'h014, 0, "after refused writes");
    expect_read(12'h018, 0, "after refused writes");
    expect_read(12'h0C0, 0, "after refused writes");
    expect_read(12'h0D0, 0, "after refused writes");

    // Byte strobes
    apb.write(12'h048, 32'h0000_1122);
    apb.access(1'b1, 12'h048, 32'h0000_A5C3, 4'b0010, unused, slverr);
    if (slverr) error("TAGS write with PSTRB 0010 answered PSLVERR");
    expect_read(12'h048, 32'h0000_A522, "PSTRB 0010");
    apb.access(1'b1, 12'h048, 32'h0000_00C3, 4'b0001, unused, slverr);
    expect_read(12'h048, 32'h0000_A5C3, "PSTRB 0001");
    apb.access(1'b1, 12'h048, 32'h0000_0000, 4'b0000, unused, slverr);
    expect_read(12'h048, 32'h0000_A5C3, "PSTRB 0000");
    apb.write(12'h058, 32'h0000_0000);
    apb.access(1'b1, 12'h058, 32'h2345_6789, 4'b1100, unused, slverr);
    expect_read(12'h058, 32'h2345_0000, "PSTRB 1100");
    apb.write(12'h010, 32'h0000_0005);
    apb.access(1'b1, 12'h010, 32'h0000_000A, 4'b0000, unused, slverr);
    expect_read(12'h010, 32'h0000_0005, "IRQ_MASK with PSTRB 0000");
    apb.write(12'h048, 32'h0);
    apb.write(12'h058, 32'h0);
    apb.write(12'h010, 32'h0);
    expect_read(12'h0C8, 0, "active copy with no job");
  endtask

  // Illegal reads

  task automatic illegal_read(bit [31:0] addr, int len, int size, int burst, string what);
    bdn_tb_txn txn;
    txn = new();
    txn.id = 7;
    txn.job = -1;
    txn.tiles = 1;
    txn.beats = len + 1;
    txn.expect_resp = 2'b10;
    repeat (len + 1) txn.expected.push_back('0);
    codec.ar_txn = txn;
    codec.vif.arid <= 6'd7;
    codec.vif.araddr <= addr;
    codec.vif.arlen <= 8'(len);
    codec.vif.arsize <= 3'(size);
    codec.vif.arburst <= 2'(burst);
    codec.ar_busy = 1'b1;
    illegal_reads++;
    while (codec.ar_busy || collector.reads.size() > 0) @(posedge vif.clk);
    $display("[tb] illegal read (%s) answered", what);
  endtask

  // One read per broken burst rule while the job is active, each answered
  // with zeros and SLVERR and counted in ILLEGAL_READS
  task automatic illegal_reads_in_job(bdn_tb_job_desc desc);
    bit [31:0] tile;
    int        beats;
    int        last_col;
    codec.paused = 1'b1;
    while (codec.ar_busy || collector.reads.size() > 0) @(posedge vif.clk);
    beats = desc.depth10 ? 16 : 8;
    last_col = desc.width_tiles - 1;
    tile = codec.aperture(1'b1, desc.depth10, desc.frame_parity, 0, 1, 0);
    illegal_read(tile, beats - 1, 4, 0, "FIXED burst");
    illegal_read(tile, beats - 1, 3, 1, "8-byte beats");
    illegal_read(tile, beats - 2, 4, 1, "part of a tile");
    illegal_read(tile + 16, beats - 1, 4, 1, "not on a tile boundary");
    illegal_read(codec.aperture(1'b1, desc.depth10, desc.frame_parity, 0, 1, last_col),
                 2 * beats - 1, 4, 1, "past the frame width");
    illegal_read(codec.aperture(1'b1, desc.depth10, desc.frame_parity, 0, desc.height_rows, 0),
                 beats - 1, 4, 1, "below the luma plane");
    illegal_read(codec.aperture(1'b1, desc.depth10, desc.frame_parity, 1, desc.height_rows / 2, 0),
                 beats - 1, 4, 1, "below the chroma plane");
    illegal_read(codec.aperture(1'b0, desc.depth10, desc.frame_parity, 0, 1, 0), beats - 1, 4, 1,
                 "target surface");
    illegal_read(codec.aperture(1'b1, desc.depth10, !desc.frame_parity, 0, 1, 0), beats - 1, 4, 1,
                 "other frame parity");
    if (!desc.depth10) illegal_read(tile | 32'h2000, beats - 1, 4, 1, "address bit 13 set");
    codec.paused = 1'b0;
  endtask

  // Shadow against active copy: the next job is armed while the first one
  // runs, and the active copy must keep the first job's values
  task automatic run_shadow();
    bit [31:0] value;
    setup();
    codec.switch_at_once = 1'b1;
    start_job(cfg.jobs[0], 1'b1);
    illegal_reads_in_job(cfg.jobs[0]);
    for (int k = 1; k < cfg.jobs.size(); k++) begin
      start_job(cfg.jobs[k], 1'b0);
      apb.read(12'h008, value);
      if (value[0] && value[1]) begin
        check_active_copy(cfg.jobs[k-1]);
        for (int offset = 'h40; offset <= 'h7C; offset += 4) begin
          if (offset == 'h5C) continue;
          apb.read(12'(offset), value);
          if (value != shadow_value(cfg.jobs[k], offset))
            error($sformatf(
                  "shadow %03h reads %08h while armed, %08h written",
                  offset,
                  value,
                  shadow_value(
                      cfg.jobs[k], offset
                  )
                  ));
        end
      end else begin
        $display("[tb] job %0d was not armed behind a running job (STATUS %08h)", k, value);
      end
      finish_job(cfg.jobs[k-1]);
    end
    finish_job(cfg.jobs[cfg.jobs.size()-1]);
    finish();
  endtask

  // Common steps

  task automatic setup();
    bit [31:0] value;
    foreach (cfg.preloads[i]) if (!dram.preload(cfg.preloads[i])) error("preload failed");
    dram.rules = cfg.dram_rules;
    foreach (cfg.jobs[k]) begin
      bdn_tb_job_desc desc;
      desc = cfg.jobs[k];
      for (int plane = 0; plane < 2; plane++) begin
        echo_dram.reference_headers.push_back(cfg.set_bases[desc.reference_set][plane]);
        echo_dram.reference_data.push_back(cfg.set_bases[desc.reference_set][2+plane]);
      end
      foreach (desc.write_plan[i]) if (desc.write_plan[i].strobe_tile >= 0) refused_writes++;
    end
    apb.read(12'h000, value);
    if (value != 32'hBDF0_0001) error($sformatf("ID reads %08h", value));
    apb.write(12'h010, 32'hF);
  endtask

  task automatic finish();
    while (!codec.idle() || !echo_dram.echo_idle()) @(posedge vif.clk);
    clocks(100);
    final_checks();
  endtask

  // Fault log left to fill: the records read at the end and the overflow
  // count must account for every expected fault exactly once
  task automatic drain_held_log();
    bit [31:0] entry;
    bit [31:0] overflow;
    int        matched;
    int        listed;
    log_held = 1'b0;
    listed   = expected_faults.size();
    matched  = 0;
    forever begin
      apb.read(12'h018, entry);
      if (!entry[31]) break;
      faults++;
      cause_records[entry[27:24]]++;
      if (match_fault(entry)) matched++;
      else
        error($sformatf(
              "fault logged: plane %0d row %0d col %0d tag %0d cause %0d (unexpected or twice)",
              entry[15],
              entry[14:6],
              entry[5:0],
              entry[23:16],
              entry[27:24]
              ));
    end
    apb.read(12'h01C, overflow);
    expected_overflow = int'(overflow);
    $display("[tb] held log: %0d records read, %0d lost to overflow, %0d faults expected", matched,
             overflow, listed);
    if (matched + int'(overflow) != listed)
      error($sformatf(
            "%0d records and %0d overflows for %0d faulted tiles", matched, overflow, listed));
    if (listed > 32 && matched != 32)
      error($sformatf("%0d records kept in a log of 32 with %0d faults", matched, listed));
    // Tiles lost to the overflow are not listed
    expected_faults.delete();
    apb.write(12'h00C, 32'hF);
  endtask

  function longint tile_requests();
    longint total;
    total = 0;
    foreach (collector.jobs[i]) total += longint'(collector.jobs[i].read_tiles);
    return total;
  endfunction

  task automatic check_counters();
    bit [31:0] value;
    bit [31:0] overflow;
    longint    sum;
    apb.read(12'h01C, overflow);
    sum = 0;
    for (int cause = 1; cause <= 12; cause++) begin
      apb.read(12'(32'h100 + 4 * cause), value);
      sum += longint'(value);
      if (value < cause_records[cause] || (overflow == 0 && value != cause_records[cause]))
        error($sformatf(
              "FAULT_COUNT cause %0d reads %0d, %0d records logged",
              cause,
              value,
              cause_records[cause]
              ));
    end
    if (sum != longint'(faults) + longint'(overflow))
      error($sformatf("FAULT_COUNT total %0d, %0d records and %0d overflows", sum, faults, overflow
            ));
    expect_read(12'h02C, 32'(refused_writes), "REFUSED_WRITES");
    expect_read(12'h140, 32'(echo_dram.sectors_written), "SECTORS_WRITTEN");
    expect_read(12'h144, 32'(echo_dram.sectors_read), "SECTORS_READ");
    expect_read(12'h148, 32'(echo_dram.record_reads), "RECORD_READS");
    expect_read(12'h14C, 32'(echo_dram.header_reads), "HEADER_READS");
    sum = 0;
    for (int offset = 'h150; offset <= 'h15C; offset += 4) begin
      apb.read(12'(offset), value);
      sum += longint'(value);
    end
    if (sum != tile_requests() - longint'(illegal_reads))
      error($sformatf(
            "TILES_HIT to TILES_FAULTED add up to %0d, %0d legal tile requests",
            sum,
            tile_requests() - longint'(illegal_reads)
            ));
  endtask


  // Frame parity

  task automatic wait_codec_quiet();
    while (codec.aw_busy || codec.w_queue.size() > 0 || codec.ar_busy ||
           collector.reads.size() > 0 || collector.writes.size() > 0) begin
      service_irq();
      @(posedge vif.clk);
    end
  endtask

  // Cycles until REFUSED_WRITES reaches the expected count, for the report
  task automatic refused_count_change(int limit);
    bit [31:0] value;
    longint    start;
    start = cycle;
    forever begin
      apb.read(12'h02C, value);
      if (value == 32'(refused_writes) || cycle - start > longint'(limit)) break;
    end
    $display("[tb] REFUSED_WRITES reads %0d at cycle %0d, %0d cycles after the write's response",
             value, cycle, cycle - start + 16);
  endtask

  // A write and a read of the other parity while the frame is still being
  // written, then the next job armed with the same parity as the running
  // one and a write and a read of the other parity presented right after
  // the running job's last write response. All four must be refused
  // without a fault record, and the frames must match the model.
  task automatic run_parity();
    bit [31:0] status;
    bdn_tb_job_desc first;
    first = cfg.jobs[0];
    setup();
    start_job(first, 1'b1);

    while (dram.write_bursts < 24) @(posedge vif.clk);
    codec.paused = 1'b1;
    wait_codec_quiet();
    $display("[tb] write and read of the other parity at cycle %0d, %0d DRAM writes so far", cycle,
             dram.write_bursts);
    codec.probe(first.depth10, !first.frame_parity);
    illegal_reads++;
    refused_writes++;
    wait_codec_quiet();
    clocks(16);
    expect_read(12'h02C, 32'(refused_writes), "REFUSED_WRITES after a write of the other parity");
    refused_count_change(3000);
    expect_read(12'h028, 32'(illegal_reads), "ILLEGAL_READS after a read of the other parity");
    apb.read(12'h008, status);
    if (status[2:0] != 3'b001)
      error($sformatf("STATUS %08h after the other parity mid-frame, active expected", status));
    codec.paused = 1'b0;

    if (cfg.jobs[1].frame_parity != first.frame_parity)
      error("the second job must have the first one's parity");
    codec.probe_after_job = first.index;
    start_job(cfg.jobs[1], 1'b0);
    illegal_reads++;
    refused_writes++;
    finish_job(first);
    for (int k = 1; k < cfg.jobs.size(); k++) begin
      finish_job(cfg.jobs[k]);
      if (k + 1 < cfg.jobs.size()) start_job(cfg.jobs[k+1], 1'b1);
    end
    expect_read(12'h02C, 32'(refused_writes), "REFUSED_WRITES at the end");
    finish();
  endtask

  // Shadow rewritten while armed: a decoy descriptor is armed behind the
  // running job and then overwritten, and the job that starts must be the
  // one written last
  task automatic run_shadow_rewrite();
    bit              [31:0] status;
    bit              [31:0] value;
    bdn_tb_job_desc         next;
    bdn_tb_job_desc         decoy;
    bdn_tb_codec_job        job;
    bdn_tb_job_stats        stats;
    setup();
    start_job(cfg.jobs[0], 1'b1);
    next = cfg.jobs[1];
    decoy = new next;
    decoy.target_tag = (next.target_tag + 100) % 256;
    decoy.reference_tag = (next.reference_tag + 50) % 256;
    decoy.target_set = 7;
    decoy.reference_set = 8;
    decoy.width_tiles = next.width_tiles / 2;
    decoy.window_rows[0] = 1;
    decoy.trailing_rows[0] = 0;
    decoy.conceal[0] = next.conceal[0] ^ 1;
    decoy.write_timeout = next.write_timeout + 1000;
    decoy.conceal_slverr = !next.conceal_slverr;
    clocks(200);
    write_descriptor(decoy);
    apb.write(12'h004, 32'h1);
    apb.read(12'h008, status);
    if (status[1:0] != 2'b11)
      error($sformatf(
            "STATUS %08h after arming the decoy, a running job and an armed shadow expected", status
            ));

    foreach (next.faults[i]) expected_faults.push_back(next.faults[i]);
    for (int plane = 0; plane < 2; plane++)
      dram.watch(cfg.set_bases[next.target_set][plane], cfg.set_bases[next.target_set][2+plane],
                 next.write_timeout);
    write_descriptor(next);
    trace.mark("arm", next.index, cycle);
    apb.read(12'h008, status);
    if (status[1:0] != 2'b11)
      error($sformatf("STATUS %08h after rewriting the armed shadow, still armed expected", status
            ));
    for (int offset = 'h40; offset <= 'h7C; offset += 4) begin
      if (offset == 'h5C) continue;
      apb.read(12'(offset), value);
      if (value != shadow_value(next, offset))
        error($sformatf(
              "shadow %03h reads %08h after the rewrite, %08h written",
              offset,
              value,
              shadow_value(
                  next, offset
              )
              ));
    end
    job = make_job(next);
    codec.add_job(job);
    codec.released = next.index;
    stats = collector.job(next.index);
    stats.latency_limit = next.check_latency_max;

    finish_job(cfg.jobs[0]);
    wait_status(32'h3, 32'h1, "rewritten job active");
    check_active_copy(next);
    for (int k = 1; k < cfg.jobs.size(); k++) begin
      finish_job(cfg.jobs[k]);
      if (k + 1 < cfg.jobs.size()) start_job(cfg.jobs[k+1], 1'b1);
    end
    finish();
  endtask

  // Fault log drained by the handler while records stream into it. Every
  // faulted tile must be either read from the log or counted in
  // FAULT_OVERFLOW, and the log must have been full at least once.
  task automatic reconcile_log();
    bit [31:0] overflow;
    int        lost;
    service_irq();
    apb.read(12'h01C, overflow);
    lost = expected_faults.size();
    $display("[tb] log race: %0d records read, %0d lost to overflow, %0d expected faults not read",
             faults, overflow, lost);
    if (int'(overflow) != lost)
      error($sformatf("FAULT_OVERFLOW %0d, but %0d expected faults were never read", overflow, lost
            ));
    if (overflow == 0) error("the fault log never overflowed, so the race was not exercised");
    expected_faults.delete();
    expected_overflow = int'(overflow);
  endtask

  virtual task automatic final_checks();
    if (log_held) drain_held_log();
    if (cfg.scenario == "log_race") reconcile_log();
    if (cfg.scenario == "counters" || (cfg.scenario_args.size() > 3 && cfg.scenario_args[3] != 0))
      check_counters();
    super.final_checks();
    if (cfg.scenario == "stale" && echo_dram.echoes_sent != cfg.expect_stale)
      error($sformatf(
            "%0d responses sent twice, %0d planned", echo_dram.echoes_sent, cfg.expect_stale));
    if (cfg.scenario == "stale" && echo_dram.echoes_before_ar == 0)
      error("no response was sent again ahead of its tracker's next read");
    if (!echo_dram.drained()) error("DRAM model still holds responses the block never took");
    $display(
        "[tb] %0d fault records around aborts, %0d stale responses sent, %0d ahead of an AR, %0d moved",
        tolerated, echo_dram.echoes_sent, echo_dram.echoes_before_ar, echo_dram.echoes_moved);
    if (abort_done_seen || cfg.scenario.substr(0, 4) == "abort")
      $display(
          "[tb] tiles outstanding at the abort: %0d returned with data, %0d concealed",
          collector.abort_tiles[0],
          collector.abort_tiles[1]
      );
  endtask

  virtual task automatic run();
    case (cfg.scenario)
      "abort": run_abort();
      "abort_switch": run_abort_switch();
      "registers": begin
        run_registers();
        run_shadow();
      end
      "parity": run_parity();
      "shadow_rewrite": run_shadow_rewrite();
      "counters", "backlog", "stale", "log_race": begin
        setup();
        start_job(cfg.jobs[0], 1'b1);
        foreach (cfg.jobs[k]) begin
          finish_job(cfg.jobs[k]);
          if (k + 1 < cfg.jobs.size()) start_job(cfg.jobs[k+1], 1'b1);
        end
        finish();
      end
      default: begin
        error($sformatf("unknown scenario %s", cfg.scenario));
      end
    endcase
  endtask
endclass
